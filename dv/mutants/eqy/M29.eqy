# Twiddle step: the shift operand takes the width of the assignment target

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/engine/hth_engine_pkg.sv gold/rtl/engine/hth_fft_stage_cfg.sv --top hth_fft_stage_cfg
prep -top hth_fft_stage_cfg

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/engine/hth_engine_pkg.sv gate/rtl/engine/hth_fft_stage_cfg.sv --top hth_fft_stage_cfg
prep -top hth_fft_stage_cfg

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 12
engine smtbmc
timeout 600

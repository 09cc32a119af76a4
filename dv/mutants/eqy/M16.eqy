# Peak detector compare: a tie returns the same value either way

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/detect/hth_det_decim.sv --top hth_det_decim
prep -top hth_det_decim

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/detect/hth_det_decim.sv --top hth_det_decim
prep -top hth_det_decim

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 12
engine smtbmc
timeout 600

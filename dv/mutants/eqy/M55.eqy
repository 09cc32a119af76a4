# Stage-2 wait term: where umax_r equals n8 the difference is 0, the value both compares give

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/regs/hth_regs_pkg.sv gold/rtl/regs/hth_regs_adm.sv --top hth_regs_adm
prep -top hth_regs_adm

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/regs/hth_regs_pkg.sv gate/rtl/regs/hth_regs_adm.sv --top hth_regs_adm
prep -top hth_regs_adm

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 12
engine smtbmc
timeout 600

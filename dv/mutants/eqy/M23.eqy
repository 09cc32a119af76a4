# Distance part-select: the assignment keeps only the partition-size bits

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/intake/hth_intake_space.sv --top hth_intake_space
prep -top hth_intake_space

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/intake/hth_intake_space.sv --top hth_intake_space
prep -top hth_intake_space

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 12
engine smtbmc
timeout 600

# Distance part-select: the assignment keeps only the partition-size bits
# Keep only ports and register outputs as match points, so that every partition is
# the next-state logic of one register or the logic of one output.

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/intake/hth_intake_space.sv --top hth_intake_space
prep -top hth_intake_space
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/intake/hth_intake_space.sv --top hth_intake_space
prep -top hth_intake_space
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 2
engine smtbmc
timeout 600

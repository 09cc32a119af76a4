# Release of a hold: done_r is read only while hold_r is set, and every take that sets
# hold_r clears done_r in the same cycle
# Keep only ports and register outputs as match points, so that every partition is
# the next-state logic of one register or the logic of one output.

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/regs/hth_regs_pkg.sv gold/rtl/regs/hth_regs_hold.sv --top hth_regs_hold
prep -top hth_regs_hold
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/regs/hth_regs_pkg.sv gate/rtl/regs/hth_regs_hold.sv --top hth_regs_hold
prep -top hth_regs_hold
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

# Keep the done flags inside the partitions of the hold flags that read them, so that
# the proof sees each take clear them
[match hth_regs_hold]
gold-nomatch done_r
gate-nomatch done_r

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 12
engine smtbmc
timeout 600

# Wait count of the commit hold: counting down from zero passes 7, 6 and 5 and meets
# RISE_CYCLES + 1 = 4 after four steps, as counting up does, and stops there. The count
# is read only by its compares with 4, so the wait ends in the same cycle. The count
# differs between the designs on the way, so it is no match point, and the flip-flops
# start from zero, as after reset.
# Keep only ports and register outputs as match points, so that every partition is
# the next-state logic of one register or the logic of one output.

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/regs/hth_regs_pkg.sv gold/rtl/regs/hth_regs_hist_hold.sv --top hth_regs_hist_hold
prep -top hth_regs_hist_hold
opt_clean -purge
setundef -zero -init
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/regs/hth_regs_pkg.sv gate/rtl/regs/hth_regs_hist_hold.sv --top hth_regs_hist_hold
prep -top hth_regs_hist_hold
opt_clean -purge
setundef -zero -init
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[match hth_regs_hist_hold]
gold-nomatch count_r
gate-nomatch count_r

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 12
engine abc pdr
timeout 600

# Release of a hold: done_r is read only while hold_r is set, and every take that sets
# hold_r clears done_r in the same cycle. The changed line writes done_r, whose only
# reader is hold_r, so both designs keep the hold output alone. The other outputs read
# hold_r through logic that is the same in both. The flip-flops start from zero, as
# after reset, because a state with hold_r set and the two done flags apart is never
# reached but would otherwise be a start state.
# Keep only ports and register outputs as match points, so that every partition is
# the next-state logic of one register or the logic of one output.

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/regs/hth_regs_pkg.sv gold/rtl/regs/hth_regs_hold.sv --top hth_regs_hold
prep -top hth_regs_hold
delete -port hth_regs_hold/o:* hth_regs_hold/o:o_hold %d
opt_clean -purge
setundef -zero -init
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/regs/hth_regs_pkg.sv gate/rtl/regs/hth_regs_hold.sv --top hth_regs_hold
prep -top hth_regs_hold
delete -port hth_regs_hold/o:* hth_regs_hold/o:o_hold %d
opt_clean -purge
setundef -zero -init
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

# Keep the hold and done flags inside the partition of the hold output, so that the
# proof sees each take clear the done flag
[match hth_regs_hold]
gold-nomatch done_r
gate-nomatch done_r
gold-nomatch hold_r
gate-nomatch hold_r

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 12
engine abc pdr
timeout 600

# Channel shift of the job tracker: the part select reaches three bits past the top
# of ch_r, but the concatenation is cut back to the width of ch_r on assignment, so
# only its low part, the bits of the original select, reaches the register.
# Keep only ports and register outputs as match points, so that every partition is
# the next-state logic of one register or the logic of one output.

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/zoom/hth_zoom_track.sv --top hth_zoom_track
prep -top hth_zoom_track
opt_clean -purge
setundef -zero -init
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[gate]
read_slang -Wno-range-oob gate/rtl/pkg/hth_pkg.sv gate/rtl/zoom/hth_zoom_track.sv --top hth_zoom_track
prep -top hth_zoom_track
opt_clean -purge
setundef -zero -init
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 12
engine abc pdr
timeout 600

# Valid shift of the zoom mixer: the part select reaches three bits past the top of
# valid_r, but the concatenation is cut back to the width of valid_r on assignment, so
# only its low part, the bits of the original select, reaches the register. The valid
# shift feeds only o_valid, so the proof keeps that output alone.
# Keep only ports and register outputs as match points, so that every partition is
# the next-state logic of one register or the logic of one output.

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/zoom/hth_zoom_tables_pkg.sv gold/rtl/zoom/hth_zoom_pkg.sv gold/rtl/zoom/hth_zoom_mixer.sv --top hth_zoom_mixer
prep -top hth_zoom_mixer
delete -port hth_zoom_mixer/o_line hth_zoom_mixer/o_tag
opt_clean -purge
setundef -zero -init
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[gate]
read_slang -Wno-range-oob gate/rtl/pkg/hth_pkg.sv gate/rtl/zoom/hth_zoom_tables_pkg.sv gate/rtl/zoom/hth_zoom_pkg.sv gate/rtl/zoom/hth_zoom_mixer.sv --top hth_zoom_mixer
prep -top hth_zoom_mixer
delete -port hth_zoom_mixer/o_line hth_zoom_mixer/o_tag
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

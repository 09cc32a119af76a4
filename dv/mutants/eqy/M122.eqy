# Its proof took 889 s on a loaded machine, close to the default limit, so it has three times that.
# limit 2700 s
# Final line shift of the delay lines: the part select reaches three entries past the
# top of the line, but the concatenation is cut back to the width of the line on
# assignment, so only its low part, the entries of the original select, reaches the
# register. The final lines are read only by the final taps, so the proof keeps that
# output alone. The mutated copy is read with -Wno-range-oob, because slang refuses a
# select past the top of a vector, which the language allows.
# Keep only ports and register outputs as match points, so that every partition is
# the next-state logic of one register or the logic of one output.

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/zoom/hth_zoom_tables_pkg.sv gold/rtl/zoom/hth_zoom_pkg.sv gold/rtl/zoom/hth_zoom_lines.sv lines_env.sv --top hth_mutant_lines_env
prep -top hth_mutant_lines_env
flatten
delete -port hth_mutant_lines_env/o_due_valid hth_mutant_lines_env/o_due hth_mutant_lines_env/o_wr_valid hth_mutant_lines_env/o_wr_ch hth_mutant_lines_env/o_wr_stage hth_mutant_lines_env/o_etaps
opt_clean -purge
setundef -zero -init
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[gate]
read_slang -Wno-range-oob gate/rtl/pkg/hth_pkg.sv gate/rtl/zoom/hth_zoom_tables_pkg.sv gate/rtl/zoom/hth_zoom_pkg.sv gate/rtl/zoom/hth_zoom_lines.sv lines_env.sv --top hth_mutant_lines_env
prep -top hth_mutant_lines_env
flatten
delete -port hth_mutant_lines_env/o_due_valid hth_mutant_lines_env/o_due hth_mutant_lines_env/o_wr_valid hth_mutant_lines_env/o_wr_ch hth_mutant_lines_env/o_wr_stage hth_mutant_lines_env/o_etaps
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

# Its proof took 454 s on a loaded machine, so it has three times that.
# limit 1400 s
# Reset value of a short line's fill parity: a channel's lines are written only after
# a squash of that channel, which clears the parity, so the reset value never reaches
# a due output (lines_env.sv). The parity is no match point, so that the partition
# of the due outputs holds it, and the flip-flops start from zero, as after reset.
# The parity array is mapped to flip-flops, because the solver takes no memory.
# Keep only ports and register outputs as match points, so that every partition is
# the next-state logic of one register or the logic of one output.

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/zoom/hth_zoom_tables_pkg.sv gold/rtl/zoom/hth_zoom_pkg.sv gold/rtl/zoom/hth_zoom_lines.sv lines_env.sv --top hth_mutant_lines_env
prep -top hth_mutant_lines_env
flatten
memory_map
delete -port hth_mutant_lines_env/o_due hth_mutant_lines_env/o_wr_valid hth_mutant_lines_env/o_wr_ch hth_mutant_lines_env/o_wr_stage hth_mutant_lines_env/o_etaps hth_mutant_lines_env/o_ftaps
opt_clean -purge
setundef -zero -init
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/zoom/hth_zoom_tables_pkg.sv gate/rtl/zoom/hth_zoom_pkg.sv gate/rtl/zoom/hth_zoom_lines.sv lines_env.sv --top hth_mutant_lines_env
prep -top hth_mutant_lines_env
flatten
memory_map
delete -port hth_mutant_lines_env/o_due hth_mutant_lines_env/o_wr_valid hth_mutant_lines_env/o_wr_ch hth_mutant_lines_env/o_wr_stage hth_mutant_lines_env/o_etaps hth_mutant_lines_env/o_ftaps
opt_clean -purge
setundef -zero -init
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[match hth_mutant_lines_env]
gold-nomatch *spar_r*
gate-nomatch *spar_r*
gold-nomatch *seen_r*
gate-nomatch *seen_r*

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 12
engine abc pdr
timeout 600

# Admission proofs took 5 to 15 minutes each on a loaded machine, so each has three times the longest.
# limit 2700 s
# Rate flag reset value: phase 6 of every channel loads the flag before phase 8 reads it
# Keep only ports and register outputs as match points, so that every partition is
# the next-state logic of one register or the logic of one output.

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/regs/hth_regs_pkg.sv gold/rtl/regs/hth_regs_adm_terms.sv gold/rtl/regs/hth_regs_adm.sv --top hth_regs_adm
prep -top hth_regs_adm
flatten
delete -port hth_regs_adm/o:* hth_regs_adm/o:o_admit %d
opt_clean -purge
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/regs/hth_regs_pkg.sv gate/rtl/regs/hth_regs_adm_terms.sv gate/rtl/regs/hth_regs_adm.sv --top hth_regs_adm
prep -top hth_regs_adm
flatten
delete -port hth_regs_adm/o:* hth_regs_adm/o:o_admit %d
opt_clean -purge
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

# Keep the flag and the phase tokens inside the partition that reads the flag, so
# that the proof sees the load in phase 6 ahead of the read in phase 8
[match hth_regs_adm]
gold-nomatch fail_rate_r
gate-nomatch fail_rate_r
gold-nomatch bound_tok_r
gate-nomatch bound_tok_r

# The sat strategy reports registers whose next state differs as equivalent, so use
# sby. Try a short proof first, and a deep one where it leaves the answer unknown,
# which the partitions that hold the flag and the phase tokens need
[strategy short]
use sby
depth 2
engine smtbmc
timeout 300

[strategy deep]
use sby
depth 12
engine smtbmc
timeout 600

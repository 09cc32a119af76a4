# Admission proofs took 5 to 15 minutes each on a loaded machine, so each has three times the longest.
# limit 2700 s
# Latency term: the constant 3 fits either cast width, and the product takes its width from the sum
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

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 2
engine smtbmc
timeout 600

# Reset value of the fresh flag: after a reset the flag is loaded from cand_load in
# every cycle, so the two designs differ only in the first cycle after a reset, in
# which cand_valid_r is clear. The DMA reads the flag only through win_ok, which it
# reads only where cand_valid is set (eligible in hth_dma.sv), so the proof compares
# the flag behind that mask, read by hth_mutant_fresh_read in M108_read.sv. The fresh
# and valid flags are no match points, so that the partition of the masked flag holds
# both, and the flip-flops start from zero, as after reset.
# Keep only ports and register outputs as match points, so that every partition is
# the next-state logic of one register or the logic of one output.

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/common/hth_ram_tp.sv gold/rtl/dma/hth_dma_src.sv M108_read.sv --top hth_mutant_fresh_read
prep -top hth_mutant_fresh_read
flatten
opt_clean -purge
setundef -zero -init
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/common/hth_ram_tp.sv gate/rtl/dma/hth_dma_src.sv M108_read.sv --top hth_mutant_fresh_read
prep -top hth_mutant_fresh_read
flatten
opt_clean -purge
setundef -zero -init
select -set kept t:*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @kept %d
select -clear

[match hth_mutant_fresh_read]
gold-nomatch *cand_fresh*
gate-nomatch *cand_fresh*
gold-nomatch *cand_valid*
gate-nomatch *cand_valid*

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 12
engine abc pdr
timeout 600

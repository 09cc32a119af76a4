[tasks]
burst : full bmc
cover : full cov
outstanding : cut deep
outstanding_cover : cut cov

[options]
bmc: mode bmc
bmc: depth 14
cov: mode cover
cov: depth 24
deep: mode bmc
deep: depth 18

[engines]
bmc: smtbmc bitwuzla
cov: smtbmc yices
deep: abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS --top hth_formal_dma hth_pkg.sv hth_formal_rst_dist.sv hth_ram_tp.sv hth_fifo.sv hth_skid.sv hth_dma_src.sv hth_dma_cap.sv hth_dma_hist.sv hth_dma_busy.sv hth_dma.sv hth_formal_dma.sv
full: cutpoint w:*u_beats.o_rdata
full: cutpoint w:*u_buf.o_rdata
# Leave the capture beat addresses free. Every check holds for any address, and the
# address adders would otherwise lengthen the proof several times.
full: cutpoint w:*u_cap.addr_r
cut: cutpoint w:u_dma.g_src*.u_src.o_*
cut: cutpoint w:u_dma.u_cap.o_*
cut: chformal -remove c:*a_dma_len* c:*a_dma_page* c:*a_dma_ring* c:*a_dma_window*
prep -top hth_formal_dma

[files]
../../rtl/pkg/hth_pkg.sv
hth_formal_rst_dist.sv
../../rtl/common/hth_ram_tp.sv
../../rtl/common/hth_fifo.sv
../../rtl/common/hth_skid.sv
../../rtl/dma/hth_dma_src.sv
../../rtl/dma/hth_dma_cap.sv
../../rtl/dma/hth_dma_hist.sv
../../rtl/dma/hth_dma_busy.sv
../../rtl/dma/hth_dma.sv
hth_formal_dma.sv

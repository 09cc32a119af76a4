[tasks]
k1 : bmc c2k1
k2 : bmc c2k2
cover : cov c2k2

[options]
bmc: mode bmc
k1: depth 77
k2: depth 50
cov: mode cover
cov: depth 16

[engines]
bmc: abc bmc3
cov: btor btormc

[script]
c2k1: read_slang -DFORMAL -DSYNTHESIS -G CHANNELS=2 -G PROBES=1 -G KMAX=1 --top hth_formal_zoom hth_pkg.sv hth_ram_tp.sv hth_rst_dist.sv hth_zoom_tables_pkg.sv hth_zoom_pkg.sv hth_zoom_mixer.sv hth_zoom_fir_early.sv hth_zoom_fir_final.sv hth_zoom_gain.sv hth_zoom_edf.sv hth_zoom_track.sv hth_zoom_lines.sv hth_zoom_sched.sv hth_zoom_merge.sv hth_zoom.sv hth_formal_zoom.sv
c2k2: read_slang -DFORMAL -DSYNTHESIS -G CHANNELS=2 -G PROBES=1 -G KMAX=2 --top hth_formal_zoom hth_pkg.sv hth_ram_tp.sv hth_rst_dist.sv hth_zoom_tables_pkg.sv hth_zoom_pkg.sv hth_zoom_mixer.sv hth_zoom_fir_early.sv hth_zoom_fir_final.sv hth_zoom_gain.sv hth_zoom_edf.sv hth_zoom_track.sv hth_zoom_lines.sv hth_zoom_sched.sv hth_zoom_merge.sv hth_zoom.sv hth_formal_zoom.sv
cutpoint w:u_zoom.u_mixer.o_line w:u_zoom.u_early.o_line w:u_zoom.u_final.o_line w:u_zoom.u_gain.o_sample w:u_zoom.u_gain.o_sat
cov: cutpoint w:u_zoom.u_merge.u_ram.o_rdata
prep -top hth_formal_zoom

[files]
../../rtl/pkg/hth_pkg.sv
../../rtl/common/hth_ram_tp.sv
../../rtl/common/hth_rst_dist.sv
../../rtl/zoom/hth_zoom_tables_pkg.sv
../../rtl/zoom/hth_zoom_pkg.sv
../../rtl/zoom/hth_zoom_mixer.sv
../../rtl/zoom/hth_zoom_fir_early.sv
../../rtl/zoom/hth_zoom_fir_final.sv
../../rtl/zoom/hth_zoom_gain.sv
../../rtl/zoom/hth_zoom_edf.sv
../../rtl/zoom/hth_zoom_track.sv
../../rtl/zoom/hth_zoom_lines.sv
../../rtl/zoom/hth_zoom_sched.sv
../../rtl/zoom/hth_zoom_merge.sv
../../rtl/zoom/hth_zoom.sv
hth_formal_zoom.sv

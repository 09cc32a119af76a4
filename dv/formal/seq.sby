[tasks]
n64_bmc : n64 bmc
n64_cover : n64 cov

[options]
bmc: mode bmc
cov: mode cover
n64: depth 70

[engines]
bmc: abc bmc3
cov: smtbmc yices

[script]
n64: read_slang -DFORMAL -DSYNTHESIS -G LOG2N=6 --top hth_formal_seq hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_fft_seq.sv hth_formal_seq.sv
prep -top hth_formal_seq

[files]
../../rtl/pkg/hth_pkg.sv
../../rtl/engine/hth_engine_pkg.sv
../../rtl/engine/hth_fft_stage_cfg.sv
../../rtl/engine/hth_fft_agen.sv
../../rtl/engine/hth_fft_seq.sv
hth_formal_seq.sv

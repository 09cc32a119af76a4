[tasks]
n64_bmc : n64 bmc
n64_pdr : n64 pdr
n64_cover : n64 cov
n128_bmc : n128 bmc
n128_pdr : n128 pdr
n256_bmc : n256 bmc
n256_pdr : n256 pdr

[options]
bmc: mode bmc
pdr: mode prove
cov: mode cover
n64: depth 70
n128: depth 130
n256: depth 130

[engines]
bmc: abc bmc3
cov: smtbmc yices
pdr: abc pdr

[script]
n64: read_slang -DFORMAL -DSYNTHESIS -G LOG2N=6 --top hth_formal_seq hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_fft_seq.sv hth_formal_seq.sv
n128: read_slang -DFORMAL -DSYNTHESIS -G LOG2N=7 --top hth_formal_seq hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_fft_seq.sv hth_formal_seq.sv
n256: read_slang -DFORMAL -DSYNTHESIS -G LOG2N=8 --top hth_formal_seq hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_fft_seq.sv hth_formal_seq.sv
prep -top hth_formal_seq

[files]
../../rtl/pkg/hth_pkg.sv
../../rtl/engine/hth_engine_pkg.sv
../../rtl/engine/hth_fft_stage_cfg.sv
../../rtl/engine/hth_fft_agen.sv
../../rtl/engine/hth_fft_seq.sv
hth_formal_seq.sv

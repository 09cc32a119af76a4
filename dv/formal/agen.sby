[tasks]
n16 : n16_cfg bmc
n32 : n32_cfg bmc
n16w12 : n16w12_cfg bmc
n32w12 : n32w12_cfg bmc
n16w14 : n16w14_cfg bmc
n32w14 : n32w14_cfg bmc
n64w14 : n64w14_cfg bmc
n64 : n64_cfg bmc
n128 : n128_cfg bmc
n256 : n256_cfg bmc
n16_cover : n16_cfg cov
n32_cover : n32_cfg cov
n16w12_cover : n16w12_cfg cov
n32w12_cover : n32w12_cfg cov
n64w14_cover : n64w14_cfg cov
n64_cover : n64_cfg cov
n128_cover : n128_cfg cov
n256_cover : n256_cfg cov

[options]
bmc: mode bmc
cov: mode cover
n16_cfg: depth 6
n32_cfg: depth 10
n16w12_cfg: depth 6
n32w12_cfg: depth 10
n16w14_cfg: depth 6
n32w14_cfg: depth 10
n64w14_cfg: depth 14
n64_cfg: depth 14
n128_cfg: depth 22
n256_cfg: depth 38

[engines]
bmc: abc bmc3
cov: smtbmc yices

[script]
n16_cfg: read_slang -DFORMAL -G ADDR_W=4 -G LOG2N=4 --top hth_formal_agen hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_formal_agen.sv
n32_cfg: read_slang -DFORMAL -G ADDR_W=6 -G LOG2N=5 --top hth_formal_agen hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_formal_agen.sv
n16w12_cfg: read_slang -DFORMAL -G ADDR_W=12 -G LOG2N=4 --top hth_formal_agen hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_formal_agen.sv
n32w12_cfg: read_slang -DFORMAL -G ADDR_W=12 -G LOG2N=5 --top hth_formal_agen hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_formal_agen.sv
n16w14_cfg: read_slang -DFORMAL -G ADDR_W=14 -G LOG2N=4 --top hth_formal_agen hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_formal_agen.sv
n32w14_cfg: read_slang -DFORMAL -G ADDR_W=14 -G LOG2N=5 --top hth_formal_agen hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_formal_agen.sv
n64w14_cfg: read_slang -DFORMAL -G ADDR_W=14 -G LOG2N=6 --top hth_formal_agen hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_formal_agen.sv
n64_cfg: read_slang -DFORMAL -G ADDR_W=12 -G LOG2N=6 --top hth_formal_agen hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_formal_agen.sv
n128_cfg: read_slang -DFORMAL -G ADDR_W=12 -G LOG2N=7 --top hth_formal_agen hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_formal_agen.sv
n256_cfg: read_slang -DFORMAL -G ADDR_W=12 -G LOG2N=8 --top hth_formal_agen hth_pkg.sv hth_engine_pkg.sv hth_fft_stage_cfg.sv hth_fft_agen.sv hth_formal_agen.sv
prep -top hth_formal_agen

[files]
../../rtl/pkg/hth_pkg.sv
../../rtl/engine/hth_engine_pkg.sv
../../rtl/engine/hth_fft_stage_cfg.sv
../../rtl/engine/hth_fft_agen.sv
hth_formal_agen.sv

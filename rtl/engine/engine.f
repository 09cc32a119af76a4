rtl/engine/hth_engine_pkg.sv
rtl/engine/hth_twiddle_rom.sv
rtl/engine/hth_twiddle.sv
rtl/engine/hth_fft_stage_cfg.sv
rtl/engine/hth_fft_agen.sv
rtl/engine/hth_bfly.sv
rtl/engine/hth_fft_seq.sv
rtl/engine/hth_engine.sv

# Engine unit tests

TESTS += eng_agen
eng_agen_TOP   := tb_agen
eng_agen_FILES := -f rtl/common.f -f rtl/engine/engine.f dv/units/engine/tb_agen.sv
eng_agen_C     := dv/model/hth_model.c
eng_agen_SEED  := 1
eng_agen_DUT   := hth_fft_agen

TESTS += eng_fft
eng_fft_TOP   := tb_engine
eng_fft_FILES := -f rtl/common.f -f rtl/engine/engine.f dv/units/engine/tb_engine.sv
eng_fft_C     := dv/model/hth_model.c
eng_fft_SEED  := 1
eng_fft_DUT   := hth_engine
eng_fft_ARGS  := +frames=60

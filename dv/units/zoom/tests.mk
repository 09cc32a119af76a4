# Zoom unit tests

TESTS += zoom_pass
zoom_pass_TOP   := tb_zoom
zoom_pass_FILES := -f rtl/common.f -f rtl/zoom/zoom.f dv/units/zoom/tb_zoom.sv dv/formal/hth_zoom_sva.sv
zoom_pass_C     := dv/model/hth_model_zoom.c
zoom_pass_SEED  := 1
zoom_pass_DUT   := hth_zoom
zoom_pass_ARGS  := +mode=pass

# One channel at one sample a clock at every k, bit-exact against the model
TESTS += zoom_one
zoom_one_TOP   := tb_zoom
zoom_one_FILES := $(zoom_pass_FILES)
zoom_one_C     := dv/model/hth_model_zoom.c
zoom_one_SEED  := 2
zoom_one_DUT   := hth_zoom
zoom_one_ARGS  := +mode=one

# Eight channels at one sample a clock in adversarial interleavings
TESTS += zoom_mix
zoom_mix_TOP   := tb_zoom
zoom_mix_FILES := $(zoom_pass_FILES)
zoom_mix_C     := dv/model/hth_model_zoom.c
zoom_mix_SEED  := 3
zoom_mix_DUT   := hth_zoom
zoom_mix_ARGS  := +mode=mix +rounds=30

# Restarts, second commits, disables and reset under traffic at every k
TESTS += zoom_restart
zoom_restart_TOP   := tb_zoom
zoom_restart_FILES := $(zoom_pass_FILES)
zoom_restart_C     := dv/model/hth_model_zoom.c
zoom_restart_SEED  := 4
zoom_restart_DUT   := hth_zoom
zoom_restart_ARGS  := +mode=restart

TESTS += zoom_arith
zoom_arith_TOP   := tb_zoom_arith
zoom_arith_FILES := -f rtl/common.f -f rtl/zoom/zoom.f dv/units/zoom/tb_zoom_arith.sv
zoom_arith_C     := dv/units/zoom/zoom_arith_ref.c
zoom_arith_SEED  := 1

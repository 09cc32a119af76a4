# Zoom unit tests

TESTS += zoom_pass
zoom_pass_TOP   := tb_zoom
zoom_pass_FILES := -f rtl/common.f -f rtl/zoom/zoom.f dv/units/zoom/tb_zoom.sv
zoom_pass_SEED  := 1
zoom_pass_DUT   := hth_zoom
zoom_pass_ARGS  := +mode=pass

TESTS += zoom_arith
zoom_arith_TOP   := tb_zoom_arith
zoom_arith_FILES := -f rtl/common.f -f rtl/zoom/zoom.f dv/units/zoom/tb_zoom_arith.sv
zoom_arith_C     := dv/units/zoom/zoom_arith_ref.c
zoom_arith_SEED  := 1

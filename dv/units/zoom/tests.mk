# Zoom unit tests

TESTS += zoom_pass
zoom_pass_TOP   := tb_zoom
zoom_pass_FILES := -f rtl/common.f -f rtl/zoom/zoom.f dv/units/zoom/tb_zoom.sv
zoom_pass_SEED  := 1
zoom_pass_DUT   := hth_zoom
zoom_pass_ARGS  := +mode=pass

rtl/zoom/hth_zoom_pkg.sv
rtl/zoom/hth_zoom.sv

rtl/zoom/hth_zoom_tables_pkg.sv
rtl/zoom/hth_zoom_pkg.sv
rtl/zoom/hth_zoom_mixer.sv
rtl/zoom/hth_zoom_fir_early.sv
rtl/zoom/hth_zoom_fir_final.sv
rtl/zoom/hth_zoom_gain.sv
rtl/zoom/hth_zoom_edf.sv
rtl/zoom/hth_zoom_track.sv
rtl/zoom/hth_zoom_lines.sv
rtl/zoom/hth_zoom_sched.sv
rtl/zoom/hth_zoom_merge.sv
rtl/zoom/hth_zoom.sv

rtl/window/hth_window_coef.sv
rtl/window/hth_window.sv

TESTS += win_products
win_products_TOP   := tb_window
win_products_FILES := -f rtl/common.f -f rtl/window/window.f dv/units/window/tb_window.sv
win_products_SEED  := 1
win_products_DUT   := hth_window

TESTS += fs_wheel
fs_wheel_TOP   := tb_fstore
fs_wheel_FILES := -f rtl/common.f -f rtl/fstore/fstore.f dv/units/fstore/tb_fstore.sv
fs_wheel_SEED  := 1
fs_wheel_DUT   := hth_fstore

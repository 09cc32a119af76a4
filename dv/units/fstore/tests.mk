TESTS += fs_wheel
fs_wheel_TOP   := tb_fstore
fs_wheel_FILES := -f rtl/common.f -f rtl/fstore/fstore.f dv/units/fstore/tb_fstore.sv
fs_wheel_SEED  := 1
fs_wheel_DUT   := hth_fstore

TESTS += fs_capture
fs_capture_TOP   := tb_fscap
fs_capture_FILES := -f rtl/common.f -f rtl/fstore/fstore.f dv/units/fstore/tb_fscap.sv
fs_capture_SEED  := 1
fs_capture_DUT   := hth_fstore

TESTS += fs_capture_s2
fs_capture_s2_TOP   := tb_fscap
fs_capture_s2_FILES := -f rtl/common.f -f rtl/fstore/fstore.f dv/units/fstore/tb_fscap.sv
fs_capture_s2_SEED  := 2
fs_capture_s2_DUT   := hth_fstore

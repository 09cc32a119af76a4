TESTS += det_records
det_records_TOP   := tb_detect
det_records_FILES := -f rtl/common.f -f rtl/detect/detect.f -f rtl/trigger/trigger.f dv/units/detect/tb_detect.sv
det_records_SEED  := 1
det_records_DUT   := hth_detect

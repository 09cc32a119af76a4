TESTS += trig_mask
trig_mask_TOP   := tb_trigger
trig_mask_FILES := -f rtl/common.f -f rtl/trigger/trigger.f dv/units/trigger/tb_trigger.sv
trig_mask_SEED  := 2
trig_mask_DUT   := hth_trigger

TESTS += trig_mask
trig_mask_TOP   := tb_trigger
trig_mask_FILES := -f rtl/common.f -f rtl/trigger/trigger.f dv/units/trigger/tb_trigger.sv
trig_mask_SEED  := 1
trig_mask_DUT   := hth_trigger

# The same bench at seven more seeds, 4 and 6 among them
TRIG_SEEDS := 2 3 4 5 6 7 8
TESTS += $(addprefix trig_mask_s,$(TRIG_SEEDS))
$(foreach s,$(TRIG_SEEDS),$(eval trig_mask_s$(s)_TOP   := tb_trigger))
$(foreach s,$(TRIG_SEEDS),$(eval trig_mask_s$(s)_FILES := $(trig_mask_FILES)))
$(foreach s,$(TRIG_SEEDS),$(eval trig_mask_s$(s)_SEED  := $(s)))
$(foreach s,$(TRIG_SEEDS),$(eval trig_mask_s$(s)_DUT   := hth_trigger))

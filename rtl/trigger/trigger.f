rtl/trigger/hth_trigger.sv

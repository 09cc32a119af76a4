rtl/persist/hth_persist.sv

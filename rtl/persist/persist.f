rtl/persist/hth_persist_pkg.sv
rtl/persist/hth_persist_banks.sv
rtl/persist/hth_persist_lane.sv
rtl/persist/hth_persist_in.sv
rtl/persist/hth_persist_chan.sv
rtl/persist/hth_persist_clear.sv
rtl/persist/hth_persist_rdout.sv
rtl/persist/hth_persist.sv

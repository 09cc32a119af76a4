rtl/fstore/hth_fstore_rd.sv
rtl/fstore/hth_fstore_cap.sv
rtl/fstore/hth_fstore.sv

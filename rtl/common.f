rtl/pkg/hth_pkg.sv
rtl/common/hth_ram_sp.sv
rtl/common/hth_ram_tp.sv
rtl/common/hth_fifo.sv
rtl/common/hth_skid.sv

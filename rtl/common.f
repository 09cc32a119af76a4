rtl/pkg/hth_pkg.sv
rtl/common/hth_ram_sp.sv
rtl/common/hth_ram_tp.sv
rtl/common/hth_fifo.sv
rtl/common/hth_skid.sv
rtl/common/hth_rst_dist.sv
rtl/common/hth_sram_sp_cell.sv
rtl/common/hth_sram_tp_cell.sv
rtl/common/hth_ram_sp_macro.sv
rtl/common/hth_ram_tp_macro.sv

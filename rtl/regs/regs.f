rtl/regs/hth_regs_check.sv
rtl/regs/hth_regs_evt.sv
rtl/regs/hth_regs.sv

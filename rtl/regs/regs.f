rtl/regs/hth_regs_pkg.sv
rtl/regs/hth_regs_check.sv
rtl/regs/hth_regs_evt.sv
rtl/regs/hth_regs_adm_terms.sv
rtl/regs/hth_regs_adm.sv
rtl/regs/hth_regs_drain.sv
rtl/regs/hth_regs_hold.sv
rtl/regs/hth_regs_hist_hold.sv
rtl/regs/hth_regs_gather.sv
rtl/regs/hth_regs_read.sv
rtl/regs/hth_regs.sv

`verilator_config
// Waivers, each with its reason

// APB PPROT is accepted at the port and ignored by the specification
lint_off -rule UNUSEDSIGNAL -file "*/rtl/regs/hth_regs.sv" -match "*i_pprot*"

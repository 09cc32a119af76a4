rtl/intake/hth_intake_space.sv
rtl/intake/hth_intake.sv

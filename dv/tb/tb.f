+incdir+dv/tb
dv/tb/tb_if.sv
dv/tb/tb_pkg.sv
dv/tests/top_tests.sv
dv/formal/hth_formal_sched_bound.sv
dv/tb/tb_top.sv

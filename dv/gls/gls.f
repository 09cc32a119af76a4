+incdir+dv/tb
dv/tb/tb_if.sv
dv/tb/tb_pkg.sv
dv/tests/top_tests.sv
dv/gls/tb_gls.sv

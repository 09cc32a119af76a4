[tasks]
update : bmc
update_cover : cov

[options]
bmc: mode bmc
bmc: depth 32
cov: mode cover
cov: depth 32

[engines]
bmc: abc bmc3
cov: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top hth_formal_persist hth_pkg.sv hth_persist_pkg.sv hth_ram_sp.sv hth_ram_tp.sv hth_persist_banks.sv hth_persist_lane.sv hth_formal_persist.sv
prep -top hth_formal_persist

[files]
../../rtl/pkg/hth_pkg.sv
../../rtl/persist/hth_persist_pkg.sv
../../rtl/common/hth_ram_sp.sv
../../rtl/common/hth_ram_tp.sv
../../rtl/persist/hth_persist_banks.sv
../../rtl/persist/hth_persist_lane.sv
hth_formal_persist.sv

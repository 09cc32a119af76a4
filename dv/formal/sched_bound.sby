[tasks]
one : bmc r1
two : bmc r2
cover : cov r1
induct : prv inv

[options]
bmc: mode bmc
r1: depth 48
r2: depth 48
cov: mode cover
cov: depth 40
prv: mode prove
prv: depth 20

[engines]
bmc: abc scorr; dc2; scorr -F 2; dc2; bmc3
cov: smtbmc yices
prv: smtbmc bitwuzla

[script]
r1: read_slang -DFORMAL -DSYNTHESIS -G RESERVED=1 --top hth_formal_sched hth_pkg.sv hth_formal_rst_dist.sv hth_ram_tp.sv hth_sched_arb.sv hth_sched_queue.sv hth_sched_resv.sv hth_sched_drr.sv hth_sched_hold.sv hth_sched.sv hth_formal_sched_bound.sv hth_formal_sched.sv
r2: read_slang -DFORMAL -DSYNTHESIS -G RESERVED=2 --top hth_formal_sched hth_pkg.sv hth_formal_rst_dist.sv hth_ram_tp.sv hth_sched_arb.sv hth_sched_queue.sv hth_sched_resv.sv hth_sched_drr.sv hth_sched_hold.sv hth_sched.sv hth_formal_sched_bound.sv hth_formal_sched.sv
inv: read_slang -DFORMAL -DSYNTHESIS -G RESERVED=1 -G INVARIANTS=1 --top hth_formal_sched hth_pkg.sv hth_formal_rst_dist.sv hth_ram_tp.sv hth_sched_arb.sv hth_sched_queue.sv hth_sched_resv.sv hth_sched_drr.sv hth_sched_hold.sv hth_sched.sv hth_formal_sched_bound.sv hth_formal_sched.sv
prep -top hth_formal_sched

[files]
../../rtl/pkg/hth_pkg.sv
hth_formal_rst_dist.sv
../../rtl/common/hth_ram_tp.sv
../../rtl/sched/hth_sched_arb.sv
../../rtl/sched/hth_sched_queue.sv
../../rtl/sched/hth_sched_resv.sv
../../rtl/sched/hth_sched_drr.sv
../../rtl/sched/hth_sched_hold.sv
../../rtl/sched/hth_sched.sv
hth_formal_sched_bound.sv
hth_formal_sched.sv

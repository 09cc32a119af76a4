[tasks]
order : tags bmc free
kept : tags bmc keep
cover : tags cov free
conserve : notags deep free

[options]
bmc: mode bmc
order: depth 12
kept: depth 14
cov: mode cover
cov: depth 20
deep: mode bmc
deep: depth 16

[engines]
bmc: abc bmc3
cov: smtbmc yices
deep: abc bmc3

[script]
keep: read_slang -DFORMAL -DSYNTHESIS -G KEEP_ENABLE=1 --top hth_formal_queue hth_pkg.sv hth_ram_tp.sv hth_sched_arb.sv hth_sched_queue.sv hth_formal_queue.sv
free: read_slang -DFORMAL -DSYNTHESIS -G KEEP_ENABLE=0 --top hth_formal_queue hth_pkg.sv hth_ram_tp.sv hth_sched_arb.sv hth_sched_queue.sv hth_formal_queue.sv
tags: cutpoint w:u_queue.g_slice[0].u_ram.o_rdata w:u_queue.g_slice[1].u_ram.o_rdata w:u_queue.g_slice[2].u_ram.o_rdata
notags: cutpoint w:u_queue.g_slice*.u_ram.o_rdata
notags: chformal -remove c:*a_queue_order* c:*a_queue_no_skip*
prep -top hth_formal_queue

[files]
../../rtl/pkg/hth_pkg.sv
../../rtl/common/hth_ram_tp.sv
../../rtl/sched/hth_sched_arb.sv
../../rtl/sched/hth_sched_queue.sv
hth_formal_queue.sv

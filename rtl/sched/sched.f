rtl/sched/hth_sched_arb.sv
rtl/sched/hth_sched_queue.sv
rtl/sched/hth_sched.sv

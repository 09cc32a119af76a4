rtl/sched/hth_sched_arb.sv
rtl/sched/hth_sched_queue.sv
rtl/sched/hth_sched_resv.sv
rtl/sched/hth_sched_drr.sv
rtl/sched/hth_sched_hold.sv
rtl/sched/hth_sched.sv

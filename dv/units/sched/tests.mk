# Frame scheduler unit tests
TESTS += sched_rand
sched_rand_TOP   := tb_sched
sched_rand_FILES := -f rtl/common.f -f rtl/sched/sched.f dv/formal/hth_formal_sched_bound.sv \
  dv/units/sched/tb_sched.sv
sched_rand_SEED  := 1
sched_rand_DUT   := hth_sched

TESTS += sched_rand_s2
sched_rand_s2_TOP   := tb_sched
sched_rand_s2_FILES := -f rtl/common.f -f rtl/sched/sched.f dv/formal/hth_formal_sched_bound.sv \
  dv/units/sched/tb_sched.sv
sched_rand_s2_SEED  := 2
sched_rand_s2_DUT   := hth_sched

TESTS += sched_stall
sched_stall_TOP   := tb_sched
sched_stall_FILES := -f rtl/common.f -f rtl/sched/sched.f dv/formal/hth_formal_sched_bound.sv \
  dv/units/sched/tb_sched.sv
sched_stall_SEED  := 3
sched_stall_DUT   := hth_sched
sched_stall_ARGS  := +stall=1

TESTS += sched_stall_s4
sched_stall_s4_TOP   := tb_sched
sched_stall_s4_FILES := $(sched_stall_FILES)
sched_stall_s4_SEED  := 4
sched_stall_s4_DUT   := hth_sched
sched_stall_s4_ARGS  := +stall=1

TESTS += sched_wrap
sched_wrap_TOP   := tb_sched
sched_wrap_FILES := -f rtl/common.f -f rtl/sched/sched.f dv/formal/hth_formal_sched_bound.sv \
  dv/units/sched/tb_sched.sv
sched_wrap_SEED  := 4
sched_wrap_DUT   := hth_sched
sched_wrap_ARGS  := +wrap=1

TESTS += sched_resv_raw
sched_resv_raw_TOP   := tb_sched
sched_resv_raw_FILES := -f rtl/common.f -f rtl/sched/sched.f dv/formal/hth_formal_sched_bound.sv \
  dv/units/sched/tb_sched.sv
sched_resv_raw_SEED  := 5
sched_resv_raw_DUT   := hth_sched
sched_resv_raw_ARGS  := +raw_background=1

# The same and the random mix with the histogram share on, which raises the raw unloads
TESTS += sched_resv_raw_share
sched_resv_raw_share_TOP   := tb_sched
sched_resv_raw_share_FILES := $(sched_resv_raw_FILES)
sched_resv_raw_share_SEED  := 5
sched_resv_raw_share_DUT   := hth_sched
sched_resv_raw_share_ARGS  := +raw_background=1 +hist_share=1

TESTS += sched_rand_share
sched_rand_share_TOP   := tb_sched
sched_rand_share_FILES := $(sched_resv_raw_FILES)
sched_rand_share_SEED  := 7
sched_rand_share_DUT   := hth_sched
sched_rand_share_ARGS  := +hist_share=1

# Armed channel whose PRE rises with a backlog, the dip frame pushed during a head refill
TESTS += sched_dip
sched_dip_TOP   := tb_sched
sched_dip_FILES := -f rtl/common.f -f rtl/sched/sched.f dv/formal/hth_formal_sched_bound.sv \
  dv/units/sched/tb_sched.sv
sched_dip_SEED  := 6
sched_dip_DUT   := hth_sched
sched_dip_ARGS  := +dip=1

# Round robin with QUANTUM below the largest charged cost, shared by 2^k additions of quanta
TESTS += sched_drr_small_quantum
sched_drr_small_quantum_TOP   := tb_sched
sched_drr_small_quantum_FILES := -f rtl/common.f -f rtl/sched/sched.f \
  dv/formal/hth_formal_sched_bound.sv dv/units/sched/tb_sched.sv
sched_drr_small_quantum_SEED  := 4
sched_drr_small_quantum_DUT   := hth_sched
sched_drr_small_quantum_ARGS  := +quantum=512

# Round robin with QUANTUM 1024 on channels 4 and 6 and 2048 on 5 and 7, checked per quantum
TESTS += sched_drr_weighted
sched_drr_weighted_TOP   := tb_sched
sched_drr_weighted_FILES := -f rtl/common.f -f rtl/sched/sched.f \
  dv/formal/hth_formal_sched_bound.sv dv/units/sched/tb_sched.sv
sched_drr_weighted_SEED  := 2
sched_drr_weighted_DUT   := hth_sched
sched_drr_weighted_ARGS  := +weighted=1

# Register unit test of the commit, enable and error rules
TESTS += regs_rules
regs_rules_TOP   := tb_regs
regs_rules_FILES := -f rtl/common.f -f rtl/regs/regs.f dv/units/sched/tb_regs.sv
regs_rules_SEED  := 1
regs_rules_DUT   := hth_regs

# A 64-point channel held by its own frames beside 1024- and 4096-point channels of quanta 1:3
TESTS += sched_drr_held
sched_drr_held_TOP   := tb_sched
sched_drr_held_FILES := -f rtl/common.f -f rtl/sched/sched.f dv/formal/hth_formal_sched_bound.sv \
  dv/units/sched/tb_sched.sv
sched_drr_held_SEED  := 7
sched_drr_held_DUT   := hth_sched
sched_drr_held_ARGS  := +held=1

# As above with a QUANTUM of 16384 on the 64-point channel, more than it can use
TESTS += sched_drr_held_big
sched_drr_held_big_TOP   := tb_sched
sched_drr_held_big_FILES := -f rtl/common.f -f rtl/sched/sched.f \
  dv/formal/hth_formal_sched_bound.sv dv/units/sched/tb_sched.sv
sched_drr_held_big_SEED  := 8
sched_drr_held_big_DUT   := hth_sched
sched_drr_held_big_ARGS  := +held=1 +held_quantum=16384 +held_windows=36

# An armed channel held for long stretches by late decisions beside channels of quanta 1:2
TESTS += sched_drr_long_hold
sched_drr_long_hold_TOP   := tb_sched
sched_drr_long_hold_FILES := -f rtl/common.f -f rtl/sched/sched.f \
  dv/formal/hth_formal_sched_bound.sv dv/units/sched/tb_sched.sv
sched_drr_long_hold_SEED  := 9
sched_drr_long_hold_DUT   := hth_sched
sched_drr_long_hold_ARGS  := +long_hold=1

# Raw frames of 8192 points as the background of phases 5 and 6, charged the unload of Admission
TESTS += sched_resv_raw8192
sched_resv_raw8192_TOP   := tb_sched
sched_resv_raw8192_FILES := -f rtl/common.f -f rtl/sched/sched.f \
  dv/formal/hth_formal_sched_bound.sv dv/units/sched/tb_sched.sv
sched_resv_raw8192_SEED  := 10
sched_resv_raw8192_DUT   := hth_sched
sched_resv_raw8192_ARGS  := +raw_background=1 +raw_log2n=13

# Trace restarts of frames dropped at a full queue, given to the next stored trace frame
TESTS += sched_restart
sched_restart_TOP   := tb_sched
sched_restart_FILES := -f rtl/common.f -f rtl/sched/sched.f dv/formal/hth_formal_sched_bound.sv \
  dv/units/sched/tb_sched.sv
sched_restart_SEED  := 11
sched_restart_DUT   := hth_sched
sched_restart_ARGS  := +restart=1

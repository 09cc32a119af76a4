# Simulation runs of the formal properties as concurrent assertions

TESTS += frm_eng_sva
frm_eng_sva_TOP   := tb_engine
frm_eng_sva_FILES := -f rtl/common.f -f rtl/engine/engine.f dv/units/engine/tb_engine.sv dv/formal/hth_fft_seq_sva.sv
frm_eng_sva_C     := dv/model/hth_model.c
frm_eng_sva_SEED  := 5
frm_eng_sva_DUT   := hth_engine
frm_eng_sva_ARGS  := +frames=30

TESTS += frm_sched_sva
frm_sched_sva_TOP   := tb_sched
frm_sched_sva_FILES := -f rtl/common.f -f rtl/sched/sched.f dv/formal/hth_formal_sched_bound.sv \
  dv/units/sched/tb_sched.sv dv/formal/hth_sched_sva.sv dv/formal/hth_sched_queue_sva.sv
frm_sched_sva_SEED  := 5
frm_sched_sva_DUT   := hth_sched

TESTS += frm_dma_sva
frm_dma_sva_TOP   := tb_dma
frm_dma_sva_FILES := -f rtl/common.f -f rtl/dma/dma.f dv/units/dma/tb_dma.sv dv/formal/hth_dma_sva.sv
frm_dma_sva_SEED  := 5
frm_dma_sva_DUT   := hth_dma

TESTS += frm_sched_harness
frm_sched_harness_TOP   := tb_formal_sched
frm_sched_harness_FILES := -f rtl/common.f -f rtl/sched/sched.f dv/formal/hth_formal_sched_bound.sv \
  dv/formal/hth_formal_sched.sv dv/formal/tb_formal_sched.sv
frm_sched_harness_SEED  := 5

TESTS += dma_rings
dma_rings_TOP   := tb_dma
dma_rings_FILES := -f rtl/common.f -f rtl/dma/dma.f dv/units/dma/tb_dma.sv
dma_rings_SEED  := 1
dma_rings_DUT   := hth_dma

TESTS += dma_port_share
dma_port_share_TOP   := tb_dma
dma_port_share_FILES := $(dma_rings_FILES)
dma_port_share_SEED  := 2
dma_port_share_DUT   := hth_dma
dma_port_share_ARGS  := +port_share

TESTS += dma_port_hold
dma_port_hold_TOP   := tb_dma
dma_port_hold_FILES := $(dma_rings_FILES)
dma_port_hold_SEED  := 3
dma_port_hold_DUT   := hth_dma
dma_port_hold_ARGS  := +port_hold

TESTS += dma_port_chain
dma_port_chain_TOP   := tb_dma
dma_port_chain_FILES := $(dma_rings_FILES)
dma_port_chain_SEED  := 4
dma_port_chain_DUT   := hth_dma
dma_port_chain_ARGS  := +port_chain

TESTS += dma_hist
dma_hist_TOP   := tb_dma
dma_hist_FILES := $(dma_rings_FILES)
dma_hist_SEED  := 5
dma_hist_DUT   := hth_dma
dma_hist_ARGS  := +hist

TESTS += dma_port_chain_share
dma_port_chain_share_TOP   := tb_dma
dma_port_chain_share_FILES := $(dma_rings_FILES)
dma_port_chain_share_SEED  := 6
dma_port_chain_share_DUT   := hth_dma
dma_port_chain_share_ARGS  := +port_chain +hist_share

# A raw 4096-point unload behind a queue of 64-point trace records, with the histogram share
# off and on
TESTS += dma_trace_chain
dma_trace_chain_TOP   := tb_dma
dma_trace_chain_FILES := $(dma_rings_FILES)
dma_trace_chain_SEED  := 7
dma_trace_chain_DUT   := hth_dma
dma_trace_chain_ARGS  := +port_chain +trace_chain

TESTS += dma_trace_chain_share
dma_trace_chain_share_TOP   := tb_dma
dma_trace_chain_share_FILES := $(dma_rings_FILES)
dma_trace_chain_share_SEED  := 8
dma_trace_chain_share_DUT   := hth_dma
dma_trace_chain_share_ARGS  := +port_chain +trace_chain +hist_share

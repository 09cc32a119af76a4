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

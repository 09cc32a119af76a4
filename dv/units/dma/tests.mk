TESTS += dma_rings
dma_rings_TOP   := tb_dma
dma_rings_FILES := -f rtl/common.f -f rtl/dma/dma.f dv/units/dma/tb_dma.sv
dma_rings_SEED  := 1
dma_rings_DUT   := hth_dma

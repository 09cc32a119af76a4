rtl/dma/hth_dma_src.sv
rtl/dma/hth_dma_cap.sv
rtl/dma/hth_dma_hist.sv
rtl/dma/hth_dma_busy.sv
rtl/dma/hth_dma.sv

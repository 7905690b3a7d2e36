rtl/dma/lfg_dma_pkg.sv
rtl/dma/lfg_dma_plan.sv
rtl/dma/lfg_dma_ring.sv
rtl/dma/lfg_dma_wdata.sv
rtl/dma/lfg_dma.sv

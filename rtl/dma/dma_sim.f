-f rtl/dma/dma.f
rtl/dma/lfg_dma_checker.sv
rtl/dma/lfg_dma_bind.sv

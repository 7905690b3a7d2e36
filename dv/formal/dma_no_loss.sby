# Bounded proof of 38 cycles from reset with all three rings, which the
# register bus enables one after the other by cycle 23. The cover run, at 40
# cycles, reaches a publish, an error that drops two units and a burst split
# at the 4 KB page by cycle 29.

[options]
mode bmc
depth 38

[engines]
abc bmc3

[script]
read_slang --top lfg_dma_formal lfg_pkg.sv lfg_rec_if.sv lfg_reg_if.sv lfg_ram_pkg.sv lfg_ram_2p_tile.sv lfg_ram_2p.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lfg_dma_pkg.sv lfg_dma_plan.sv lfg_dma_ring.sv lfg_dma_wdata.sv lfg_dma.sv lfg_dma_formal_ring.sv lfg_dma_formal.sv
prep -top lfg_dma_formal
# Data registers start at zero, so the constant data bits above the tag fold away
setundef -zero -init
opt -full
opt_dff -sat
opt_clean

[files]
../../rtl/pkg/lfg_pkg.sv
../../rtl/if/lfg_rec_if.sv
../../rtl/if/lfg_reg_if.sv
../../rtl/common/lfg_ram_pkg.sv
../../rtl/common/lfg_ram_2p_tile.sv
../../rtl/common/lfg_ram_2p.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/dma/lfg_dma_pkg.sv
../../rtl/dma/lfg_dma_plan.sv
../../rtl/dma/lfg_dma_ring.sv
../../rtl/dma/lfg_dma_wdata.sv
../../rtl/dma/lfg_dma.sv
lfg_dma_formal_ring.sv
lfg_dma_formal.sv

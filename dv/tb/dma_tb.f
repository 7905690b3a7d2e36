rtl/pkg/lfg_pkg.sv
rtl/if/lfg_rec_if.sv
rtl/if/lfg_reg_if.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/dma/dma_sim.f
dv/tb/lfg_tb_dma_pkg.sv
dv/tb/lfg_tb_axi_mem.sv
dv/tb/lfg_tb_rec_src.sv
dv/tb/lfg_tb_dma.sv

rtl/common/lfg_ram_pkg.sv
rtl/common/lfg_sync2.sv
rtl/common/lfg_rst_sync.sv
rtl/common/lfg_clk_gate.sv
rtl/common/lfg_ram_sp_tile.sv
rtl/common/lfg_ram_2p_tile.sv
rtl/common/lfg_ram_sp.sv
rtl/common/lfg_ram_2p.sv
rtl/common/lfg_hs_sync.sv
rtl/common/lfg_async_fifo.sv

rtl/common/lfg_async_fifo_checker.sv
rtl/common/lfg_hs_sync_checker.sv
rtl/common/lfg_ram_sp_checker.sv
rtl/common/lfg_ram_2p_checker.sv
rtl/common/common_bind.sv

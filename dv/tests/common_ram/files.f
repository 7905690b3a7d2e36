-f rtl/common/common.f
-f rtl/common/checkers.f
-f rtl/macros/macros.f
dv/tests/common_ram/lfg_common_ram_sp_agent.sv
dv/tests/common_ram/lfg_common_ram_2p_agent.sv
dv/tests/common_ram/lfg_common_ram_tb.sv

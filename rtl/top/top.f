rtl/top/lfg_reg_unmapped.sv
rtl/top/lfg_top.sv

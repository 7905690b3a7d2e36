rtl/top/lfg_top.sv

rtl/regs/lfg_regs_global.sv
rtl/regs/lfg_regs.sv

rtl/regs/lfg_regs_checker.sv
rtl/regs/lfg_regs_bind.sv

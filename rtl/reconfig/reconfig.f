rtl/reconfig/lfg_reconfig_reduce.sv
rtl/reconfig/lfg_reconfig_arm.sv
rtl/reconfig/lfg_reconfig_regs.sv
rtl/reconfig/lfg_reconfig.sv

-f rtl/reconfig/reconfig.f
rtl/reconfig/lfg_reconfig_checker.sv
rtl/reconfig/lfg_reconfig_bind.sv

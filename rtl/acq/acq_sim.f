rtl/acq/lfg_acq_checker.sv
rtl/acq/lfg_acq_bind.sv

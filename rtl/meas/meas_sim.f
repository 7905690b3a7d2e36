-f rtl/meas/meas.f
rtl/meas/lfg_meas_checker.sv
rtl/meas/lfg_meas_queue_checker.sv
rtl/meas/lfg_meas_bind.sv

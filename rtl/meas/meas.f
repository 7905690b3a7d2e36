rtl/meas/lfg_meas_pkg.sv
rtl/meas/lfg_meas_mul.sv
rtl/meas/lfg_meas_epoch.sv
rtl/meas/lfg_meas_slots.sv
rtl/meas/lfg_meas_queue.sv
rtl/meas/lfg_meas_seq.sv
rtl/meas/lfg_meas_regs.sv
rtl/meas/lfg_meas.sv

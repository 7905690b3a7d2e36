rtl/acq/lfg_acq_pkg.sv
rtl/acq/lfg_acq_fifo.sv
rtl/acq/lfg_acq_regs.sv
rtl/acq/lfg_acq_snapshot.sv
rtl/acq/lfg_acq_aid.sv
rtl/acq/lfg_acq_ctrl.sv
rtl/acq/lfg_acq_code.sv
rtl/acq/lfg_acq_wipe.sv
rtl/acq/lfg_acq_decbuf.sv
rtl/acq/lfg_acq_issue.sv
rtl/acq/lfg_acq_row.sv
rtl/acq/lfg_acq_array.sv
rtl/acq/lfg_acq_drain.sv
rtl/acq/lfg_acq_select.sv
rtl/acq/lfg_acq_handover.sv
rtl/acq/lfg_acq.sv

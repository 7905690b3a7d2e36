// Acquisition unit testbench
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/common/checkers.f
rtl/pkg/lfg_pkg.sv
rtl/if/lfg_ring_status_if.sv
rtl/if/lfg_rec_if.sv
rtl/if/lfg_reg_if.sv
rtl/if/lfg_fill_if.sv
rtl/if/lfg_handover_if.sv
-f rtl/acq/acq.f
-f rtl/acq/acq_sim.f
dv/tb/lfg_tb_reg_master.sv
dv/tb/lfg_tb_acq.sv

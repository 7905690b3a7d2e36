rtl/sample_in/lfg_sample_front.sv
rtl/sample_in/lfg_sample_writer.sv
rtl/sample_in/lfg_sample_ring.sv
rtl/sample_in/lfg_sample_balance.sv
rtl/sample_in/lfg_sample_width.sv
rtl/sample_in/lfg_sample_regs.sv
rtl/sample_in/lfg_sample_gain_pkg.sv
rtl/sample_in/lfg_sample_gain_count.sv
rtl/sample_in/lfg_sample_gain_regs.sv
rtl/sample_in/lfg_sample_gain_loop.sv
rtl/sample_in/lfg_sample_gain_out.sv
rtl/sample_in/lfg_sample_gain.sv
rtl/sample_in/lfg_sample_in.sv

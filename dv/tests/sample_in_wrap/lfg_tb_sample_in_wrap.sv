// Sample input across the 48-bit receiver-time wrap
module lfg_tb_sample_in_wrap;
  import lfg_pkg::*;

  // 24 blocks before the wrap
  localparam logic [TickW-1:0] NearWrap = '0 - TickW'(24 * SamplesPerBlock);

  lfg_tb_sample_in_bench #(.TickStart(NearWrap)) u_bench ();

endmodule

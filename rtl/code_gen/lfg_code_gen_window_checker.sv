// Assertions inside one window generator
module lfg_code_gen_window_checker (
    input logic clk,
    input logic rst_n,
    input logic mask_update
);

  // The wrap mask is formed from the clamp registered a cycle before, so the
  // states that write it must last two cycles or more
  a_mask_two_cycles :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $rose(mask_update) |=> mask_update);

endmodule

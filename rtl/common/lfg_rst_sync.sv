// Reset synchronizer

// The raw reset is sampled like any other asynchronous level, so the domain
// enters and leaves reset on its own clock. The clock must run while the raw
// reset is asserted, and the reset takes effect two cycles after it arrives.
module lfg_rst_sync (
    input  logic clk,
    input  logic raw_rst_n,
    output logic rst_n
);

  (* async_reg = "true" *)logic meta_q;
  (* async_reg = "true" *)logic sync_q;

  always_ff @(posedge clk) begin
    meta_q <= raw_rst_n;
    sync_q <= meta_q;
  end

  assign rst_n = sync_q;

endmodule

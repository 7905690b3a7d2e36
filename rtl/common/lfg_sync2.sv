// Two-flop synchronizer

// The flops carry no reset on purpose. They only pass a level from the other
// domain, flush within two cycles of a running clock, and a reset here would
// show a false level to the receiving logic right after its own reset.
module lfg_sync2 #(
    parameter int WIDTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  (* async_reg = "true" *)logic [WIDTH-1:0] meta_q;
  (* async_reg = "true" *)logic [WIDTH-1:0] sync_q;

  always_ff @(posedge clk) begin
    meta_q <= d;
    sync_q <= meta_q;
  end

  assign q = sync_q;

endmodule

// Fixed delay line for pipeline data
module lfg_loop_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [WIDTH-1:0] line_q[DEPTH];

  always_ff @(posedge clk) begin
    line_q[0] <= d;
    for (int i = 1; i < DEPTH; i++) begin
      line_q[i] <= line_q[i-1];
    end
  end

  assign q = line_q[DEPTH-1];

endmodule

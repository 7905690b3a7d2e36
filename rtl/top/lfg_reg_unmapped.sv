// Terminates a register bus whose unit is not in this build: every access errors
module lfg_reg_unmapped (
    input logic      clk,
    input logic      rst_n,
    lfg_reg_if.unit  reg_bus
);
  import lfg_pkg::*;

  logic ack_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= reg_bus.req && !ack_q;
    end
  end

  assign reg_bus.ack   = ack_q;
  assign reg_bus.rdata = '0;
  assign reg_bus.err   = 1'b1;

endmodule

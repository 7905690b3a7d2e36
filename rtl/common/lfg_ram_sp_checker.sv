// Assertions bound into lfg_ram_sp
module lfg_ram_sp_checker #(
    parameter int DEPTH = 64,
    localparam int AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 req,
    input logic                 we,
    input logic [AddrWidth-1:0] addr,
    input logic                 ready
);

  // Checks start once reset has been seen on two edges in a row, since a
  // reset synchronizer can show a released reset for a cycle after power-up
  logic reset_held = 1'b0;
  logic reset_seen = 1'b0;
  logic active;

  always_ff @(posedge clk) begin
    reset_held <= rst_n === 1'b0;
    if (reset_held && rst_n === 1'b0) begin
      reset_seen <= 1'b1;
    end
  end

  assign active = rst_n === 1'b1 && reset_seen;

  a_control_known :
  assert property (@(posedge clk) disable iff (!active) !$isunknown({req, ready}));

  a_no_request_while_busy :
  assert property (@(posedge clk) disable iff (!active) req |-> ready);

  a_request_known :
  assert property (@(posedge clk) disable iff (!active) req |-> !$isunknown({we, addr}));

  a_address_in_range :
  assert property (@(posedge clk) disable iff (!active) req |-> addr < DEPTH);

endmodule

// Assertions bound into lfg_hs_sync
module lfg_hs_sync_checker #(
    parameter int WIDTH = 32
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic             src_ready,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_valid,
    input logic [WIDTH-1:0] dst_data,
    input logic             req_q,
    input logic [WIDTH-1:0] src_data_q,
    input logic             ack_q
);

  // Checks start once reset has been seen on two edges in a row, since a
  // reset synchronizer can show a released reset for a cycle after power-up
  logic src_reset_held = 1'b0;
  logic src_reset_seen = 1'b0;
  logic src_on;
  logic dst_reset_held = 1'b0;
  logic dst_reset_seen = 1'b0;
  logic dst_on;

  always_ff @(posedge src_clk) begin
    src_reset_held <= src_rst_n === 1'b0;
    if (src_reset_held && src_rst_n === 1'b0) begin
      src_reset_seen <= 1'b1;
    end
  end

  assign src_on = src_rst_n === 1'b1 && src_reset_seen;

  always_ff @(posedge dst_clk) begin
    dst_reset_held <= dst_rst_n === 1'b0;
    if (dst_reset_held && dst_rst_n === 1'b0) begin
      dst_reset_seen <= 1'b1;
    end
  end

  assign dst_on = dst_rst_n === 1'b1 && dst_reset_seen;

  logic             req_held;
  logic             accepted;
  logic [WIDTH-1:0] word_held;

  always_ff @(posedge src_clk) begin
    req_held  <= req_q;
    word_held <= src_data_q;
    accepted  <= src_valid && src_ready;
  end

  a_no_send_in_reset :
  assert property (@(posedge src_clk) src_rst_n === 1'b0 |-> !src_ready);

  a_no_delivery_in_reset :
  assert property (@(posedge dst_clk) dst_rst_n === 1'b0 |-> !dst_valid);

  // The word must not move while the destination may sample it
  a_word_held_during_req :
  assert property (@(posedge src_clk) disable iff (!src_on)
                   req_q && req_held |-> src_data_q == word_held);

  a_req_only_after_accept :
  assert property (@(posedge src_clk) disable iff (!src_on) req_q && !req_held |-> accepted);

  a_valid_is_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_on) dst_valid |=> !dst_valid);

  a_valid_with_ack :
  assert property (@(posedge dst_clk) disable iff (!dst_on) dst_valid |-> ack_q);

  a_data_known :
  assert property (@(posedge dst_clk) disable iff (!dst_on) dst_valid |-> !$isunknown(dst_data));

endmodule

// Assertions bound into lfg_async_fifo
module lfg_async_fifo_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 8,
    localparam int IndexWidth = $clog2(DEPTH),
    localparam int PointerWidth = IndexWidth + 1
) (
    input logic                    wr_clk,
    input logic                    wr_rst_n,
    input logic                    wr_valid,
    input logic                    wr_ready,
    input logic                    rd_clk,
    input logic                    rd_rst_n,
    input logic                    rd_valid,
    input logic                    rd_ready,
    input logic [       WIDTH-1:0] rd_data,
    input logic                    wr_up_q,
    input logic                    rd_live_q,
    input logic                    rd_live_at_wr,
    input logic [PointerWidth-1:0] wr_pointer,
    input logic [PointerWidth-1:0] wr_gray_q,
    input logic [PointerWidth-1:0] rd_gray_at_wr,
    input logic [PointerWidth-1:0] rd_pointer,
    input logic [PointerWidth-1:0] rd_gray_q,
    input logic [PointerWidth-1:0] wr_gray_at_rd
);

  // Checks start once reset has been seen on two edges in a row, since a
  // reset synchronizer can show a released reset for a cycle after power-up
  logic wr_reset_held = 1'b0;
  logic wr_reset_seen = 1'b0;
  logic wr_on;
  logic rd_reset_held = 1'b0;
  logic rd_reset_seen = 1'b0;
  logic rd_on;

  always_ff @(posedge wr_clk) begin
    wr_reset_held <= wr_rst_n === 1'b0;
    if (wr_reset_held && wr_rst_n === 1'b0) begin
      wr_reset_seen <= 1'b1;
    end
  end

  assign wr_on = wr_rst_n === 1'b1 && wr_reset_seen;

  always_ff @(posedge rd_clk) begin
    rd_reset_held <= rd_rst_n === 1'b0;
    if (rd_reset_held && rd_rst_n === 1'b0) begin
      rd_reset_seen <= 1'b1;
    end
  end

  assign rd_on = rd_rst_n === 1'b1 && rd_reset_seen;

  function automatic logic [PointerWidth-1:0] to_binary(logic [PointerWidth-1:0] gray);
    logic [PointerWidth-1:0] binary;
    binary[PointerWidth-1] = gray[PointerWidth-1];
    for (int bit_index = PointerWidth - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  logic [PointerWidth-1:0] wr_fill;
  logic [PointerWidth-1:0] rd_fill;

  assign wr_fill = wr_pointer - to_binary(rd_gray_at_wr);
  assign rd_fill = to_binary(wr_gray_at_rd) - rd_pointer;

  // Expressions checked below
  logic                    wr_open;
  logic                    wr_write;
  logic                    rd_hold;
  logic [PointerWidth-1:0] wr_gray_step;
  logic [PointerWidth-1:0] rd_gray_step;
  logic [       WIDTH-1:0] rd_data_step;
  logic                    wr_gray_jump;
  logic                    rd_gray_jump;

  assign wr_open  = wr_up_q && rd_live_at_wr;
  assign wr_write = wr_valid && wr_ready;
  assign rd_hold  = rd_valid && !rd_ready;

  always_ff @(posedge wr_clk) wr_gray_step <= wr_gray_q;
  always_ff @(posedge rd_clk) rd_gray_step <= rd_gray_q;
  always_ff @(posedge rd_clk) rd_data_step <= rd_data;

  assign wr_gray_jump = $countones(wr_gray_q ^ wr_gray_step) > 1;
  assign rd_gray_jump = $countones(rd_gray_q ^ rd_gray_step) > 1;

  // Reset blocks both ports
  a_no_write_in_reset :
  assert property (@(posedge wr_clk) wr_rst_n === 1'b0 |-> !wr_ready);

  a_no_read_in_reset :
  assert property (@(posedge rd_clk) rd_rst_n === 1'b0 |-> !rd_valid);

  // Write side
  a_wr_fill_bound :
  assert property (@(posedge wr_clk) disable iff (!wr_on) wr_open |-> wr_fill <= DEPTH);

  a_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_on) wr_write |-> wr_fill < DEPTH);

  // Outside reset the pointer moves one bit at a time
  a_wr_gray_one_step :
  assert property (@(posedge wr_clk) disable iff (!wr_on) !wr_gray_jump);

  // Read side
  a_rd_fill_bound :
  assert property (@(posedge rd_clk) disable iff (!rd_on) rd_live_q |-> rd_fill <= DEPTH);

  a_rd_gray_one_step :
  assert property (@(posedge rd_clk) disable iff (!rd_on) rd_live_q |=> !rd_gray_jump);

  a_rd_word_held :
  assert property (@(posedge rd_clk) disable iff (!rd_on)
                   rd_hold |=> !rd_live_q || (rd_valid && rd_data == rd_data_step));

  a_rd_live_starts_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_on) $rose(rd_live_q) |-> !rd_valid);

  a_rd_data_known :
  assert property (@(posedge rd_clk) disable iff (!rd_on) rd_valid |-> !$isunknown(rd_data));

endmodule

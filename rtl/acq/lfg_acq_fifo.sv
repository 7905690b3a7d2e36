// Small flop FIFO with a fill count
module lfg_acq_fifo #(
    parameter  int unsigned WIDTH  = 4,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1),
    localparam int unsigned PtrW   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic             push,
    input logic [WIDTH-1:0] push_data,

    input  logic             pop,
    output logic             pop_valid,
    output logic [WIDTH-1:0] pop_data,

    output logic [CountW-1:0] count
);

  localparam logic [PtrW-1:0] LastPtr = PtrW'(DEPTH - 1);

  logic [ WIDTH-1:0] mem_q   [DEPTH];
  logic [  PtrW-1:0] head_q;
  logic [  PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic              do_push;
  logic              do_pop;

  assign do_pop  = pop && (count_q != '0);
  assign do_push = push && (count_q != CountW'(DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (do_push) begin
        tail_q <= (tail_q == LastPtr) ? '0 : tail_q + 1'b1;
      end
      if (do_pop) begin
        head_q <= (head_q == LastPtr) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + CountW'(do_push) - CountW'(do_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) begin
      mem_q[tail_q] <= push_data;
    end
  end

  assign pop_valid = count_q != '0;
  assign pop_data  = mem_q[head_q];
  assign count     = count_q;

endmodule

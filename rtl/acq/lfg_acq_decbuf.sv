// Decimated sample buffer between the wipe and the correlator array
//
// At 1.023 Mchip/s the wipe fills one half of a ping-pong buffer with a whole
// bin while the reader replays the other half once per pass into the array's
// sample FIFO. At 10.23 Mchip/s every bin has one pass, so the wipe feeds the
// FIFO directly.
module lfg_acq_decbuf
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 start,
    input logic                 fast,
    input logic [     BinW-1:0] bin_count,
    input logic [    PassW-1:0] passes,
    input logic [DecCountW-1:0] samples,

    input  logic                in_valid,
    input  logic [2*QuantW-1:0] in_data,
    input  logic                in_last,
    output logic                in_ready,

    input  logic                out_pop,
    output logic                out_valid,
    output logic [2*QuantW-1:0] out_data
);

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned SampleW = 2 * QuantW;
  localparam int unsigned PackW = DecPerWord * SampleW;
  localparam int unsigned InWordW = $clog2(DecPerWord);
  localparam int unsigned LeftW = $clog2(DecPerWord + 1);

  logic [           1:0]              full_q;

  // Write side
  logic                               write_half_q;
  logic [  DecAddrW-1:0]              write_addr_q;
  logic [   InWordW-1:0]              write_index_q;
  logic [DecPerWord-1:0][SampleW-1:0] pack_q;
  logic [DecPerWord-1:0][SampleW-1:0] pack_word;
  logic                               take;
  logic                               write;

  // Read side
  logic                               reading_q;
  logic                               read_half_q;
  logic [      BinW-1:0]              read_bin_q;
  logic [     PassW-1:0]              read_pass_q;
  logic [  DecAddrW-1:0]              read_addr_q;
  logic [ DecCountW-1:0]              fetch_left_q;
  logic                               read;
  logic                               pend_q;
  logic [     LeftW-1:0]              pend_count_q;
  logic [     PackW-1:0]              next_q;
  logic                               next_valid_q;
  logic [     LeftW-1:0]              next_count_q;
  logic [     PackW-1:0]              cur_q;
  logic [     LeftW-1:0]              cur_left_q;
  logic                               push_cur;
  logic                               load_cur;
  logic [     LeftW-1:0]              word_count;

  logic [           1:0][  PackW-1:0] ram_rdata;
  logic [           1:0]              ram_ready;
  logic                               unused_ready;

  logic                               fifo_push;
  logic [   SampleW-1:0]              fifo_data;
  logic [FifoCountW-1:0]              fifo_count;
  logic                               fifo_full;

  assign fifo_full = fifo_count == FifoCountW'(FifoDepth);

  // Packing into the write half, eight samples to a word
  assign in_ready  = fast ? !fifo_full : !full_q[write_half_q];
  assign take      = in_valid && in_ready && !fast;
  assign write     = take && ((write_index_q == InWordW'(DecPerWord - 1)) || in_last);

  always_comb begin
    pack_word = pack_q;
    pack_word[write_index_q] = in_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      write_half_q  <= 1'b0;
      write_addr_q  <= '0;
      write_index_q <= '0;
    end else if (take) begin
      write_index_q <= write ? '0 : write_index_q + 1'b1;
      if (write) begin
        write_addr_q <= in_last ? '0 : write_addr_q + 1'b1;
        write_half_q <= write_half_q ^ in_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      pack_q <= pack_word;
    end
  end

  // Read sequencing, one replay of the half per pass
  assign word_count = (fetch_left_q > DecCountW'(DecPerWord)) ? LeftW'(DecPerWord)
      : LeftW'(fetch_left_q);
  assign read = reading_q && full_q[read_half_q] && (fetch_left_q != '0) && !next_valid_q
      && !pend_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q       <= '0;
      reading_q    <= 1'b0;
      read_half_q  <= 1'b0;
      read_bin_q   <= '0;
      read_pass_q  <= '0;
      read_addr_q  <= '0;
      fetch_left_q <= '0;
      pend_q       <= 1'b0;
    end else if (start) begin
      full_q       <= '0;
      reading_q    <= !fast;
      read_half_q  <= 1'b0;
      read_bin_q   <= '0;
      read_pass_q  <= '0;
      read_addr_q  <= '0;
      fetch_left_q <= samples;
      pend_q       <= 1'b0;
    end else begin
      pend_q <= read;
      if (write && in_last) begin
        full_q[write_half_q] <= 1'b1;
      end
      if (read) begin
        read_addr_q  <= read_addr_q + 1'b1;
        fetch_left_q <= fetch_left_q - DecCountW'(word_count);
      end
      // Next pass, or release of the half once its last word has landed
      if (reading_q && fetch_left_q == '0 && !pend_q) begin
        read_addr_q <= '0;
        if (read_pass_q == passes - 1'b1) begin
          read_pass_q         <= '0;
          full_q[read_half_q] <= 1'b0;
          read_half_q         <= !read_half_q;
          read_bin_q          <= read_bin_q + 1'b1;
          reading_q           <= read_bin_q != bin_count - 1'b1;
        end else begin
          read_pass_q <= read_pass_q + 1'b1;
        end
        fetch_left_q <= samples;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      pend_count_q <= word_count;
    end
  end

  // Unpacking
  assign push_cur = (cur_left_q != '0) && !fifo_full;
  assign load_cur = next_valid_q && ((cur_left_q == '0) || ((cur_left_q == LeftW'(1)) && push_cur));

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      next_valid_q <= 1'b0;
      cur_left_q   <= '0;
    end else begin
      if (pend_q) begin
        next_valid_q <= 1'b1;
      end else if (load_cur) begin
        next_valid_q <= 1'b0;
      end
      if (load_cur) begin
        cur_left_q <= next_count_q;
      end else if (push_cur) begin
        cur_left_q <= cur_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pend_q) begin
      next_q       <= ram_rdata[read_half_q];
      next_count_q <= pend_count_q;
    end
    if (load_cur) begin
      cur_q <= next_q;
    end else if (push_cur) begin
      cur_q <= cur_q >> SampleW;
    end
  end

  // Ping-pong halves. A half changes hands through its full flag only.
  for (genvar half = 0; half < 2; half++) begin : g_half
    lfg_ram_sp #(
        .DEPTH(DecWords),
        .WIDTH(PackW)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .req  ((write && write_half_q == half[0]) || (read && read_half_q == half[0])),
        .we   (write && write_half_q == half[0]),
        .addr ((write && write_half_q == half[0]) ? write_addr_q : read_addr_q),
        .wdata(pack_word),
        .wmask('1),
        .rdata(ram_rdata[half]),
        .ready(ram_ready[half])
    );
  end

  assign unused_ready = ^ram_ready;

  // Sample FIFO to the array. When the wipe feeds it directly, its stall
  // throttles the wipe.
  assign fifo_push = fast ? (in_valid && !fifo_full) : push_cur;
  assign fifo_data = fast ? in_data : cur_q[SampleW-1:0];

  lfg_acq_fifo #(
      .WIDTH(SampleW),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (start),
      .push     (fifo_push),
      .push_data(fifo_data),
      .pop      (out_pop),
      .pop_valid(out_valid),
      .pop_data (out_data),
      .count    (fifo_count)
  );

endmodule

// Acquisition code buffer: fill from the code generator and the replica stream
//
// A fill writes chips 0 to L-1 of the primary code, eight per beat, into the
// buffer. During a search the stream replays the code for every pass of every
// bin, from the pass's first phase onward around the code.
module lfg_acq_code
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fill
    input  logic                       fill_start,
    input  logic           [ChanW-1:0] fill_chan,
    input  logic                       fill_active,
    output logic                       fill_done,
    output logic                       fill_err,
    output logic           [ChipW-1:0] code_length,
           lfg_fill_if.acq             fill,

    // Replica stream
    input  logic                 start,
    input  logic                 boc,
    input  logic [HalfChipW-1:0] two_len,
    input  logic [HalfChipW-1:0] first,
    input  logic [     BinW-1:0] bin_count,
    input  logic [    PassW-1:0] passes,
    input  logic [DecCountW-1:0] samples,
    input  logic                 pop,
    output logic                 bit_valid,
    output logic                 bit_neg
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned BitsW = DecCountW + 1;
  localparam int unsigned InWordW = $clog2(CodeBufWordW);
  localparam logic [HalfChipW-1:0] LanesStep = HalfChipW'(AcqLanes);

  // Fill
  logic                    fill_req_q;
  logic                    filling_q;
  logic [CodeBufAddrW-1:0] fill_addr_q;
  logic                    fill_done_q;
  logic                    fill_err_q;
  logic [       ChipW-1:0] length_q;

  // Stream
  logic                    running_q;
  logic [   HalfChipW-1:0] half_chip_q;
  logic [   HalfChipW-1:0] base_q;
  logic [       BitsW-1:0] bits_left_q;
  logic [       PassW-1:0] pass_q;
  logic [        BinW-1:0] bin_q;
  logic                    issue;
  logic                    pend_q;
  logic [     InWordW-1:0] pend_bit_q;
  logic                    pend_odd_q;
  logic [   HalfChipW-1:0] next_half_chip;
  logic [     HalfChipW:0] next_base;
  logic [   HalfChipW-1:0] wrapped_base;
  logic [  FifoCountW-1:0] fifo_count;
  logic                    fifo_valid;
  logic [             0:0] fifo_bit;
  logic                    ram_we;
  logic [CodeBufAddrW-1:0] ram_addr;
  logic [CodeBufWordW-1:0] ram_rdata;
  logic                    ram_ready;
  logic                    unused_ready;

  // Fill request and beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_req_q  <= 1'b0;
      filling_q   <= 1'b0;
      fill_addr_q <= '0;
      fill_done_q <= 1'b0;
      fill_err_q  <= 1'b0;
      length_q    <= '0;
    end else begin
      fill_done_q <= 1'b0;
      fill_err_q  <= 1'b0;
      if (fill_start) begin
        fill_req_q  <= 1'b1;
        filling_q   <= 1'b1;
        fill_addr_q <= '0;
      end else if (fill_req_q && fill.req_ready) begin
        fill_req_q <= 1'b0;
      end
      if (filling_q && !fill_req_q && fill.data_valid) begin
        fill_addr_q <= fill_addr_q + 1'b1;
        if (fill.data_last) begin
          filling_q   <= 1'b0;
          fill_done_q <= !fill.err;
          fill_err_q  <= fill.err;
          length_q    <= fill.length;
        end
      end
    end
  end

  assign fill.req_valid = fill_req_q;
  assign fill.chan = fill_chan;
  assign fill.active = fill_active;
  assign fill_done = fill_done_q;
  assign fill_err = fill_err_q;
  assign code_length = length_q;

  assign ram_we = filling_q && !fill_req_q && fill.data_valid && !fill.err;

  // Stream position: the lanes' preload, then one half chip per decimated
  // sample
  assign issue = running_q && (bits_left_q != '0)
      && (fifo_count + FifoCountW'(pend_q) < FifoCountW'(FifoDepth - 1));
  assign next_half_chip = (half_chip_q == two_len - 1'b1) ? '0 : half_chip_q + 1'b1;
  assign next_base = {1'b0, base_q} + {1'b0, LanesStep};
  assign wrapped_base = HalfChipW'(next_base) - two_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      bits_left_q <= '0;
      pass_q      <= '0;
      bin_q       <= '0;
      pend_q      <= 1'b0;
    end else begin
      pend_q <= issue;
      if (start) begin
        running_q   <= 1'b1;
        half_chip_q <= first;
        base_q      <= first;
        bits_left_q <= BitsW'(samples) + BitsW'(AcqLanes);
        pass_q      <= '0;
        bin_q       <= '0;
      end else if (running_q) begin
        if (issue) begin
          half_chip_q <= next_half_chip;
          bits_left_q <= bits_left_q - 1'b1;
        end else if (bits_left_q == '0) begin
          bits_left_q <= BitsW'(samples) + BitsW'(AcqLanes);
          if (pass_q == passes - 1'b1) begin
            pass_q      <= '0;
            half_chip_q <= first;
            base_q      <= first;
            bin_q       <= bin_q + 1'b1;
            running_q   <= bin_q != bin_count - 1'b1;
          end else begin
            pass_q <= pass_q + 1'b1;
            if (next_base >= {1'b0, two_len}) begin
              base_q      <= wrapped_base;
              half_chip_q <= wrapped_base;
            end else begin
              base_q      <= HalfChipW'(next_base);
              half_chip_q <= HalfChipW'(next_base);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pend_bit_q <= half_chip_q[InWordW:1];
      pend_odd_q <= half_chip_q[0];
    end
  end

  // Buffer
  assign ram_addr = ram_we ? fill_addr_q : CodeBufAddrW'(half_chip_q >> (InWordW + 1));

  lfg_ram_sp #(
      .DEPTH(CodeBufWords),
      .WIDTH(CodeBufWordW)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ram_we || issue),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(fill.data),
      .wmask('1),
      .rdata(ram_rdata),
      .ready(ram_ready)
  );

  assign unused_ready = ram_ready;

  // Replica bits, the sign of the replica (1 for -1), with the BOC(1,1)
  // subcarrier applied on odd half chips
  lfg_acq_fifo #(
      .WIDTH(1),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (start),
      .push     (pend_q),
      .push_data(ram_rdata[pend_bit_q] ^ (boc && pend_odd_q)),
      .pop      (pop),
      .pop_valid(fifo_valid),
      .pop_data (fifo_bit),
      .count    (fifo_count)
  );

  assign bit_valid = fifo_valid;
  assign bit_neg   = fifo_bit[0];

endmodule

// Asynchronous FIFO with Gray-coded pointers and a reset exchange
//
// Each side sees the other's Gray pointer through a synchronizer, and the two
// sides exchange their reset state so that both restart empty. Each reset, and
// each interval between two resets of one side, must last at least 16 cycles
// of the slower clock.
module lfg_async_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 8,
    localparam int IndexWidth = $clog2(DEPTH),
    localparam int PointerWidth = IndexWidth + 1
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,

    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data
);

  localparam logic [PointerWidth-1:0] FullFlip = {2'b11, {(PointerWidth - 2) {1'b0}}};

  function automatic logic [PointerWidth-1:0] to_gray(logic [PointerWidth-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic logic [PointerWidth-1:0] to_binary(logic [PointerWidth-1:0] gray);
    logic [PointerWidth-1:0] binary;
    binary[PointerWidth-1] = gray[PointerWidth-1];
    for (int bit_index = PointerWidth - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  logic [       WIDTH-1:0] mem           [DEPTH];

  // Write side
  logic                    wr_up_q;
  logic [PointerWidth-1:0] wr_gray_q;
  logic [PointerWidth-1:0] wr_pointer;
  logic [PointerWidth-1:0] rd_gray_at_wr;
  logic                    rd_live_at_wr;
  logic                    wr_down_echo;
  logic                    full;
  logic                    write;

  // Read side
  logic                    rd_live_q;
  logic [PointerWidth-1:0] rd_gray_q;
  logic [PointerWidth-1:0] rd_pointer;
  logic [PointerWidth-1:0] wr_gray_at_rd;
  logic                    wr_up_at_rd;
  logic                    empty;

  // Crossings
  lfg_sync2 #(
      .WIDTH(PointerWidth + 1)
  ) u_sync_to_rd (
      .clk(rd_clk),
      .d  ({wr_up_q, wr_gray_q}),
      .q  ({wr_up_at_rd, wr_gray_at_rd})
  );

  lfg_sync2 #(
      .WIDTH(PointerWidth + 2)
  ) u_sync_to_wr (
      .clk(wr_clk),
      .d  ({rd_live_q, !wr_up_at_rd, rd_gray_q}),
      .q  ({rd_live_at_wr, wr_down_echo, rd_gray_at_wr})
  );

  // Each side keeps only its Gray pointer, so the pointer is consistent from
  // any start and the reader can adopt it as it stands.
  assign wr_pointer = to_binary(wr_gray_q);
  assign rd_pointer = to_binary(rd_gray_q);

  // Write. Words are taken only while the read side is seen live, and the
  // pointer clears in reset only after the read side has echoed the reset, so
  // the jump never reaches a live reader.
  assign full       = wr_gray_q == (rd_gray_at_wr ^ FullFlip);
  assign wr_ready   = wr_rst_n && wr_up_q && rd_live_at_wr && !full;
  assign write      = wr_valid && wr_ready;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_up_q <= 1'b0;
      if (wr_down_echo) begin
        wr_gray_q <= '0;
      end
    end else begin
      wr_up_q <= 1'b1;
      if (write) begin
        wr_gray_q <= to_gray(wr_pointer + 1'b1);
      end
    end
  end

  always_ff @(posedge wr_clk) begin
    if (write) begin
      mem[wr_pointer[IndexWidth-1:0]] <= wr_data;
    end
  end

  // Read. The read side is live only while it sees the write side up.
  assign empty    = rd_gray_q == wr_gray_at_rd;
  assign rd_valid = rd_rst_n && rd_live_q && !empty;
  assign rd_data  = mem[rd_pointer[IndexWidth-1:0]];

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_live_q <= 1'b0;
    end else begin
      rd_live_q <= wr_up_at_rd;
    end
  end

  // Drain while not live. The side shows empty and its pointer follows the
  // synchronized write pointer, which drops what is stored and also gives the
  // pointer a known value after power-up.
  always_ff @(posedge rd_clk) begin
    if (!rd_live_q) begin
      rd_gray_q <= wr_gray_at_rd;
    end else if (rd_valid && rd_ready) begin
      rd_gray_q <= to_gray(rd_pointer + 1'b1);
    end
  end

endmodule

// Two-port RAM wrapper, one read port and one write port on one clock
//
// Arrays of up to 4,096 bits are built from flops, and larger ones are tiled
// onto the platform register file that takes the least placed area. Read data
// is valid in the cycle after the read request. A read and a write of the same
// word in one cycle return the old word.
module lfg_ram_2p
  import lfg_ram_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    WIDTH-1:0] wr_data
);

  localparam bit UseMacro = (DEPTH * WIDTH) > FlopLimitBits;

  if (!UseMacro) begin : g_flops

    logic [WIDTH-1:0] mem       [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    // A read past the last word returns zero, like an empty row of tiles.
    // Without the bound an address above a depth that is not a power of two
    // reads X in simulation and an arbitrary word in the netlist.
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data_q <= ({1'b0, rd_addr} < (AddrWidth + 1)'(DEPTH)) ? mem[rd_addr] : '0;
      end
    end

    assign rd_data = rd_data_q;

  end else begin : g_macros

    localparam int Macro = pick_tp_macro(DEPTH, WIDTH);
    localparam int MacroDepth = tp_depth(Macro);
    localparam int MacroWidth = tp_width(Macro);
    localparam int MacroAddrWidth = $clog2(MacroDepth);
    localparam int Rows = ceil_div(DEPTH, MacroDepth);
    localparam int Columns = ceil_div(WIDTH, MacroWidth);
    localparam int PaddedWidth = Columns * MacroWidth;
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int WideAddrWidth = (AddrWidth > MacroAddrWidth) ? AddrWidth : MacroAddrWidth;

    logic [WideAddrWidth-1:0] wide_rd_addr;
    logic [WideAddrWidth-1:0] wide_wr_addr;
    logic [     RowWidth-1:0] rd_row;
    logic [     RowWidth-1:0] wr_row;
    logic [     RowWidth-1:0] read_row_q;
    logic [  PaddedWidth-1:0] padded_wr_data;
    logic [  PaddedWidth-1:0] row_rd_data    [2**RowWidth];
    logic [  PaddedWidth-1:0] macro_rd_data;

    always_comb begin
      padded_wr_data = '0;
      padded_wr_data[WIDTH-1:0] = wr_data;
    end

    // A RAM shallower than the macro leaves the top address bits at zero
    assign wide_rd_addr = WideAddrWidth'(rd_addr);
    assign wide_wr_addr = WideAddrWidth'(wr_addr);

    if (Rows > 1) begin : g_row_select
      assign rd_row = RowWidth'(wide_rd_addr >> MacroAddrWidth);
      assign wr_row = RowWidth'(wide_wr_addr >> MacroAddrWidth);
    end else begin : g_single_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_row_q <= rd_row;
      end
    end

    // Rows past the last tile read as zero, so the row select never leaves the array.
    for (genvar row = Rows; row < 2 ** RowWidth; row++) begin : g_empty_row
      assign row_rd_data[row] = '0;
    end

    // Tiles
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        lfg_ram_2p_tile #(
            .MACRO(Macro)
        ) u_tile (
            .clk    (clk),
            .rd_en  (rd_en && (rd_row == RowWidth'(row))),
            .rd_addr(wide_rd_addr[MacroAddrWidth-1:0]),
            .rd_data(row_rd_data[row][column*MacroWidth+:MacroWidth]),
            .wr_en  (wr_en && (wr_row == RowWidth'(row))),
            .wr_addr(wide_wr_addr[MacroAddrWidth-1:0]),
            .wr_data(padded_wr_data[column*MacroWidth+:MacroWidth])
        );
      end
    end

    assign macro_rd_data = row_rd_data[read_row_q];
    assign rd_data       = macro_rd_data[WIDTH-1:0];

  end

endmodule

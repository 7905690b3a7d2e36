// Single-port RAM wrapper with a one-cycle read
//
// Arrays of up to 4,096 bits are built from flops, and larger ones are tiled
// in depth and width onto the platform macro that takes the least placed area.
// Read data is valid in the cycle after the read request, whatever the form.
module lfg_ram_sp
  import lfg_ram_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter bit WRITE_MASK = 1'b0,
    localparam int AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 req,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    input  logic [    WIDTH-1:0] wmask,
    output logic [    WIDTH-1:0] rdata,
    output logic                 ready
);

  localparam bit UseMacro = (DEPTH * WIDTH) > FlopLimitBits;

  if (!UseMacro) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic [WIDTH-1:0] write_bits;

    assign write_bits = WRITE_MASK ? wmask : {WIDTH{1'b1}};

    always_ff @(posedge clk) begin
      if (req && we) begin
        mem[addr] <= (mem[addr] & ~write_bits) | (wdata & write_bits);
      end
      if (req && !we) begin
        rdata_q <= mem[addr];
      end
    end

    assign rdata = rdata_q;
    assign ready = 1'b1;

  end else begin : g_macros

    localparam int Macro = pick_sp_macro(DEPTH, WIDTH);
    localparam int MacroDepth = sp_depth(Macro);
    localparam int MacroWidth = sp_width(Macro);
    localparam int MacroAddrWidth = $clog2(MacroDepth);
    localparam int Rows = ceil_div(DEPTH, MacroDepth);
    localparam int Columns = ceil_div(WIDTH, MacroWidth);
    localparam int PaddedWidth = Columns * MacroWidth;
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int WideAddrWidth = (AddrWidth > MacroAddrWidth) ? AddrWidth : MacroAddrWidth;

    logic                      access;
    logic                      access_we;
    logic [     AddrWidth-1:0] access_addr;
    logic [   PaddedWidth-1:0] access_wdata;
    logic [ WideAddrWidth-1:0] wide_addr;
    logic [MacroAddrWidth-1:0] tile_addr;
    logic [      RowWidth-1:0] access_row;
    logic [      RowWidth-1:0] read_row_q;
    logic [   PaddedWidth-1:0] row_rdata     [2**RowWidth];
    logic [   PaddedWidth-1:0] macro_rdata;

    // Partial write sequencing. The macros have no write mask, so with
    // WRITE_MASK set a write whose mask is not all ones becomes a read and a
    // merged write, and ready is low for the one extra cycle that this takes.
    logic                      partial_write;
    logic                      merge_q;
    logic [     AddrWidth-1:0] merge_addr;
    logic [         WIDTH-1:0] merged_word;

    if (WRITE_MASK) begin : g_merge

      logic [AddrWidth-1:0] merge_addr_q;
      logic [    WIDTH-1:0] merge_wdata_q;
      logic [    WIDTH-1:0] merge_mask_q;

      assign partial_write = req && we && (wmask != {WIDTH{1'b1}});

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          merge_q <= 1'b0;
        end else begin
          merge_q <= partial_write;
        end
      end

      always_ff @(posedge clk) begin
        if (partial_write) begin
          merge_addr_q  <= addr;
          merge_wdata_q <= wdata;
          merge_mask_q  <= wmask;
        end
      end

      assign merge_addr  = merge_addr_q;
      assign merged_word = (rdata & ~merge_mask_q) | (merge_wdata_q & merge_mask_q);

    end else begin : g_no_merge

      assign partial_write = 1'b0;
      assign merge_q       = 1'b0;
      assign merge_addr    = '0;
      assign merged_word   = '0;

    end

    // Macro port
    always_comb begin
      access                  = req || merge_q;
      access_we               = merge_q || (we && !partial_write);
      access_addr             = merge_q ? merge_addr : addr;
      access_wdata            = '0;
      access_wdata[WIDTH-1:0] = merge_q ? merged_word : wdata;
    end

    // A RAM shallower than the macro leaves the top address bits at zero
    assign wide_addr = WideAddrWidth'(access_addr);
    assign tile_addr = wide_addr[MacroAddrWidth-1:0];

    if (Rows > 1) begin : g_row_select
      assign access_row = RowWidth'(wide_addr >> MacroAddrWidth);
    end else begin : g_single_row
      assign access_row = '0;
    end

    always_ff @(posedge clk) begin
      if (access && !access_we) begin
        read_row_q <= access_row;
      end
    end

    // Rows past the last tile read as zero, so the row select never leaves the array.
    for (genvar row = Rows; row < 2 ** RowWidth; row++) begin : g_empty_row
      assign row_rdata[row] = '0;
    end

    // Tiles
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        lfg_ram_sp_tile #(
            .MACRO(Macro)
        ) u_tile (
            .clk  (clk),
            .ce   (access && (access_row == RowWidth'(row))),
            .we   (access_we),
            .addr (tile_addr),
            .wdata(access_wdata[column*MacroWidth+:MacroWidth]),
            .rdata(row_rdata[row][column*MacroWidth+:MacroWidth])
        );
      end
    end

    assign macro_rdata = row_rdata[read_row_q];
    assign rdata       = macro_rdata[WIDTH-1:0];
    assign ready       = !merge_q;

  end

endmodule

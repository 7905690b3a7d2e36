// One two-port register file macro, chosen by index from the macro table
module lfg_ram_2p_tile
  import lfg_ram_pkg::*;
#(
    parameter int MACRO = 0,
    localparam int MacroDepth = tp_depth(MACRO),
    localparam int MacroWidth = tp_width(MACRO),
    localparam int AddrWidth = $clog2(MacroDepth)
) (
    input  logic                  clk,
    input  logic                  rd_en,
    input  logic [ AddrWidth-1:0] rd_addr,
    output logic [MacroWidth-1:0] rd_data,
    input  logic                  wr_en,
    input  logic [ AddrWidth-1:0] wr_addr,
    input  logic [MacroWidth-1:0] wr_data
);

  case (MACRO)
    FAKEREGFILE_128X64: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
    FAKEREGFILE_32X46: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
    default:
    begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
  endcase

endmodule

// Assertions bound into lfg_ram_2p
module lfg_ram_2p_checker #(
    parameter int DEPTH = 64,
    localparam int AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 rd_en,
    input logic [AddrWidth-1:0] rd_addr,
    input logic                 wr_en,
    input logic [AddrWidth-1:0] wr_addr
);

  // The wrapper has no reset, so the checks start once the enables are known
  a_read_in_range :
  assert property (@(posedge clk) rd_en === 1'b1 |-> !$isunknown(rd_addr) && rd_addr < DEPTH);

  a_write_in_range :
  assert property (@(posedge clk) wr_en === 1'b1 |-> !$isunknown(wr_addr) && wr_addr < DEPTH);

endmodule

// Set-bit count of a word's 128 magnitude bits in three pipeline stages
module lfg_sample_gain_count
  import lfg_sample_gain_pkg::*;
#(
    parameter int unsigned BitsW = 128,
    parameter int unsigned SideW = 1
) (
    input logic clk,
    input logic rst_n,

    input logic             in_valid,
    input logic [BitsW-1:0] in_bits,
    input logic [SideW-1:0] in_side,

    output logic                 out_valid,
    output logic [MagCountW-1:0] out_count,
    output logic [    SideW-1:0] out_side
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned Bytes = BitsW / ByteW;
  localparam int unsigned ByteCountW = 4;
  localparam int unsigned Groups = 4;
  localparam int unsigned BytesPerGroup = Bytes / Groups;
  localparam int unsigned GroupCountW = 6;

  if (Bytes != Groups * BytesPerGroup || BytesPerGroup != 4) begin : g_bad_width
    $error("the count tree is laid out for 128 bits");
  end

  logic [          2:0]                  valid_q;
  logic [    Bytes-1:0][ ByteCountW-1:0] byte_count;
  logic [    Bytes-1:0][ ByteCountW-1:0] byte_count_q;
  logic [   Groups-1:0][GroupCountW-1:0] group_count;
  logic [   Groups-1:0][GroupCountW-1:0] group_count_q;
  logic [MagCountW-1:0]                  total;
  logic [MagCountW-1:0]                  total_q;
  logic [    SideW-1:0]                  side1_q;
  logic [    SideW-1:0]                  side2_q;
  logic [    SideW-1:0]                  side3_q;

  // Bytes
  always_comb begin
    for (int index = 0; index < Bytes; index++) begin
      byte_count[index] = '0;
      for (int bit_index = 0; bit_index < ByteW; bit_index++) begin
        byte_count[index] = byte_count[index] + ByteCountW'(in_bits[index*ByteW+bit_index]);
      end
    end
  end

  // Groups of four bytes
  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      group_count[group] = GroupCountW'(byte_count_q[group*BytesPerGroup])
          + GroupCountW'(byte_count_q[group*BytesPerGroup+1])
          + GroupCountW'(byte_count_q[group*BytesPerGroup+2])
          + GroupCountW'(byte_count_q[group*BytesPerGroup+3]);
    end
  end

  // Word
  assign total = MagCountW'(group_count_q[0]) + MagCountW'(group_count_q[1])
      + MagCountW'(group_count_q[2]) + MagCountW'(group_count_q[3]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    byte_count_q  <= byte_count;
    group_count_q <= group_count;
    total_q       <= total;
    side1_q       <= in_side;
    side2_q       <= side1_q;
    side3_q       <= side2_q;
  end

  assign out_valid = valid_q[2];
  assign out_count = total_q;
  assign out_side  = side3_q;

endmodule

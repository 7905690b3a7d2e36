// Simulation model of the fakeregfile_32x46 macro

// A read and a write of the same word on one edge return the old word.
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] mem[32];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      for (int bit_index = 0; bit_index < 46; bit_index++) begin
        if (wmask_in[bit_index]) begin
          mem[waddr_in][bit_index] <= wdata_in[bit_index];
        end
      end
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

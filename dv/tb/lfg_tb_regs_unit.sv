// Register-bus unit model with a random acknowledge delay
module lfg_tb_regs_unit
  import lfg_pkg::*;
#(
    parameter int unsigned UnitId = 0
) (
    input logic           clk,
    input logic           rst_n,
          lfg_reg_if.unit bus
);

  int                  max_delay = 20;
  int                  accesses = 0;
  logic                last_write;
  logic [ApbAddrW-1:0] last_addr;
  logic [    RegW-1:0] last_wdata;
  logic [  RegW/8-1:0] last_wstrb;

  // Answer of this model for an address, known to the testbench too
  function automatic logic [RegW-1:0] answer(logic [ApbAddrW-1:0] addr);
    return {4'(UnitId), 8'h5a, addr};
  endfunction

  function automatic logic refuses(logic [ApbAddrW-1:0] addr);
    return addr[7:2] == 6'h3d;
  endfunction

  // Driven and sampled on the falling edge, clear of the design's updates
  initial begin
    bus.ack   = 1'b0;
    bus.err   = 1'b0;
    bus.rdata = '0;
    forever begin
      @(negedge clk);
      bus.ack = 1'b0;
      if (rst_n && bus.req) begin
        int delay;
        delay = ($urandom_range(0, 7) == 0) ? $urandom_range(1, 60) : $urandom_range(1, max_delay);
        repeat (delay - 1) begin
          @(negedge clk);
          if (!rst_n) break;
        end
        if (rst_n && bus.req) begin
          accesses++;
          last_write = bus.write;
          last_addr  = bus.addr;
          last_wdata = bus.wdata;
          last_wstrb = bus.wstrb;
          bus.ack    = 1'b1;
          bus.err    = refuses(bus.addr);
          bus.rdata  = bus.write ? 32'hdead_beef : answer(bus.addr);
          @(negedge clk);
          bus.ack = 1'b0;
        end
      end
    end
  end

endmodule

// Register bus master for unit testbenches, one access at a time
module lfg_tb_reg_master (
    input logic             clk,
          lfg_reg_if.master bus
);
  import lfg_pkg::*;

  localparam int unsigned AckLimit = 64;

  int unsigned accesses = 0;
  int unsigned max_wait = 0;
  int unsigned errors = 0;

  initial begin
    bus.req   = 1'b0;
    bus.write = 1'b0;
    bus.addr  = '0;
    bus.wdata = '0;
    bus.wstrb = '0;
  end

  // The request is driven on a clock edge and held until the ack is sampled
  task automatic access (input bit write, input bit [ApbAddrW-1:0] addr, input bit [RegW-1:0] wdata,
                         input bit [RegW/8-1:0] wstrb, output bit [RegW-1:0] rdata, output bit err);
    int unsigned waited;
    // A request right after another waits a cycle, so the previous release
    // lands first. Verilator commits the release after this task's request
    // when both fall in one time step, and the request would be lost.
    if (bus.req) begin
      @(posedge clk);
    end
    bus.req   <= 1'b1;
    bus.write <= write;
    bus.addr  <= addr;
    bus.wdata <= wdata;
    bus.wstrb <= wstrb;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > AckLimit) begin
        $error("register access to 0x%05h not acknowledged within %0d cycles", addr, AckLimit);
        errors++;
        break;
      end
    end while (!bus.ack);
    rdata = bus.rdata;
    err   = bus.err;
    bus.req <= 1'b0;
    accesses++;
    if (waited > max_wait) begin
      max_wait = waited;
    end
  endtask

  task automatic write(input bit [ApbAddrW-1:0] addr, input bit [RegW-1:0] wdata, output bit err);
    bit [RegW-1:0] unused_rdata;
    access (1'b1, addr, wdata, '1, unused_rdata, err);
  endtask

  task automatic read(input bit [ApbAddrW-1:0] addr, output bit [RegW-1:0] rdata, output bit err);
    access (1'b0, addr, '0, '0, rdata, err);
  endtask

endmodule

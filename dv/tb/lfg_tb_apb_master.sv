// APB4 master with read, write and error-expecting tasks and random idle gaps
module lfg_tb_apb_master (
    input  logic                         clk,
    output logic [lfg_pkg::ApbAddrW-1:0] paddr,
    output logic                         psel,
    output logic                         penable,
    output logic                         pwrite,
    output logic [    lfg_pkg::RegW-1:0] pwdata,
    output logic [  lfg_pkg::RegW/8-1:0] pstrb,
    output logic [                  2:0] pprot,
    input  logic [    lfg_pkg::RegW-1:0] prdata,
    input  logic                         pready,
    input  logic                         pslverr
);
  import lfg_pkg::*;

  // A forwarded access answers within 64 unit cycles; we allow for the bridge
  int unsigned ready_limit = 200;
  int unsigned gap_max = 0;
  int unsigned accesses = 0;
  int unsigned failures = 0;
  int unsigned last_wait = 0;
  logic [RegW-1:0] last_prdata;
  semaphore bus_lock = new(1);
  bit active = 1'b0;
  logic [ApbAddrW-1:0] idle_addr = '0;

  initial begin
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  function automatic void fail(input string message);
    failures++;
    $error("apb: %s", message);
  endfunction

  // One transfer without an idle gap in front. Signals change on the clock
  // edge, so the setup phase starts in the cycle after the call's edge.
  task automatic transfer(input bit write, input bit [ApbAddrW-1:0] addr,
                          input bit [RegW-1:0] wdata, input bit [RegW/8-1:0] strb,
                          output bit [RegW-1:0] rdata, output bit err, output bit timed_out);
    int unsigned waited;
    bus_lock.get();
    active = 1'b1;
    paddr   <= addr;
    pwrite  <= write;
    pwdata  <= write ? wdata : $urandom();
    pstrb   <= write ? strb : '0;
    pprot   <= 3'($urandom());
    psel    <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    timed_out = 1'b0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > ready_limit) begin
        timed_out = 1'b1;
        break;
      end
    end while (!pready);
    rdata = prdata;
    last_prdata = prdata;
    err = pslverr;
    last_wait = waited;
    idle_addr = addr ^ ApbAddrW'($urandom());
    active = 1'b0;
    accesses++;
    bus_lock.put();
    if (timed_out) begin
      fail($sformatf("no PREADY within %0d cycles at 0x%05h", ready_limit, addr));
    end
  endtask

  // Bus release
  // The bus goes idle on the falling edge after a transfer unless the next one began on the same
  // rising edge. Clearing it in the task instead fails under Verilator, which commits a clear and a
  // set of one signal made in one step inside a loop in source order, and loses the next transfer.
  always @(negedge clk) begin
    if (!active && psel) begin
      psel    <= 1'b0;
      penable <= 1'b0;
      pwrite  <= 1'b0;
      paddr   <= idle_addr;
    end
  end

  task automatic idle_gap();
    if (gap_max != 0) begin
      repeat ($urandom_range(gap_max)) @(posedge clk);
    end
  endtask

  task automatic access (input bit write, input bit [ApbAddrW-1:0] addr, input bit [RegW-1:0] wdata,
                         input bit [RegW/8-1:0] strb, output bit [RegW-1:0] rdata, output bit err);
    bit timed_out;
    idle_gap();
    transfer(write, addr, wdata, strb, rdata, err, timed_out);
  endtask

  task automatic write(input bit [ApbAddrW-1:0] addr, input bit [RegW-1:0] wdata,
                       input bit [RegW/8-1:0] strb = '1);
    bit [RegW-1:0] rdata;
    bit err;
    access (1'b1, addr, wdata, strb, rdata, err);
    if (err) fail($sformatf("write 0x%08h to 0x%05h answered PSLVERR", wdata, addr));
    if (rdata != '0) fail($sformatf("write to 0x%05h returned PRDATA 0x%08h", addr, rdata));
  endtask

  task automatic read(input bit [ApbAddrW-1:0] addr, output bit [RegW-1:0] rdata);
    bit err;
    access (1'b0, addr, '0, '0, rdata, err);
    if (err) fail($sformatf("read of 0x%05h answered PSLVERR", addr));
  endtask

  task automatic read_check(input bit [ApbAddrW-1:0] addr, input bit [RegW-1:0] expected,
                            input bit [RegW-1:0] mask = '1);
    bit [RegW-1:0] rdata;
    read(addr, rdata);
    if ((rdata & mask) != (expected & mask)) begin
      fail($sformatf(
           "read of 0x%05h gave 0x%08h, expected 0x%08h under mask 0x%08h",
           addr,
           rdata,
           expected,
           mask
           ));
    end
  endtask

  task automatic write_error(input bit [ApbAddrW-1:0] addr, input bit [RegW-1:0] wdata,
                             input bit [RegW/8-1:0] strb = '1);
    bit [RegW-1:0] rdata;
    bit err;
    access (1'b1, addr, wdata, strb, rdata, err);
    if (!err) fail($sformatf("write 0x%08h to 0x%05h did not answer PSLVERR", wdata, addr));
    if (last_prdata !== '0) begin
      fail($sformatf("refused write to 0x%05h returned PRDATA 0x%08h", addr, last_prdata));
    end
  endtask

  task automatic read_error(input bit [ApbAddrW-1:0] addr);
    bit [RegW-1:0] rdata;
    bit err;
    access (1'b0, addr, '0, '0, rdata, err);
    if (!err) fail($sformatf("read of 0x%05h did not answer PSLVERR", addr));
    if (last_prdata !== '0) begin
      fail($sformatf("refused read of 0x%05h returned PRDATA 0x%08h", addr, last_prdata));
    end
  endtask

endmodule

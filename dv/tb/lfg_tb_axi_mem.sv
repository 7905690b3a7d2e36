// AXI4 write-only slave memory for testbenches
//
// Bursts are taken in order on any ID and answered in order. The memory is
// sparse (one entry per 16-byte beat). Tests steer it through tasks: random
// backpressure, a stall of a given number of cycles, a hold at a chosen point
// of a burst, an error response on a chosen burst, and reads of the memory.
// Protocol faults of the master are reported with $error.
module lfg_tb_axi_mem #(
    parameter int unsigned AddrW = 40,
    parameter int unsigned DataW = 128,
    parameter int unsigned IdW = 4,
    parameter int unsigned MaxBursts = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic [  IdW-1:0] awid,
    input  logic [AddrW-1:0] awaddr,
    input  logic [      7:0] awlen,
    input  logic [      2:0] awsize,
    input  logic [      1:0] awburst,
    input  logic             awvalid,
    output logic             awready,

    input  logic [  DataW-1:0] wdata,
    input  logic [DataW/8-1:0] wstrb,
    input  logic               wlast,
    input  logic               wvalid,
    output logic               wready,

    output logic [IdW-1:0] bid,
    output logic [    1:0] bresp,
    output logic           bvalid,
    input  logic           bready
);

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned PageBytes = 4096;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    logic [IdW-1:0]  id;
    logic [1:0]      resp;
    int unsigned     number;
    longint unsigned last_cycle;
  } burst_t;

  // Memory and burst log
  logic [DataW-1:0] mem[longint unsigned];
  burst_t log_bursts[$];

  // Bursts between address and response
  burst_t pending_data[$];
  burst_t pending_resp[$];
  int unsigned data_beat;

  // Steering
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned b_delay_max = 0;
  longint unsigned stall_left = 0;
  int unsigned burst_count = 0;
  int unsigned resp_delay = 0;
  int unsigned resp_hold = 0;
  longint unsigned cycles = 0;
  logic [1:0] forced_resp[int unsigned];

  // Random backpressure in percent of cycles ready, and a response delay
  task automatic set_backpressure(input int unsigned aw_pct, input int unsigned w_pct,
                                  input int unsigned b_delay);
    aw_ready_pct = aw_pct;
    w_ready_pct  = w_pct;
    b_delay_max  = b_delay;
  endtask

  // No response earlier than the given number of cycles after the burst's last beat
  task automatic hold_responses(input int unsigned hold);
    resp_hold = hold;
  endtask

  // Accept nothing and answer nothing for the given number of cycles
  task automatic stall(input longint unsigned cycles);
    stall_left = cycles;
  endtask

  // Answer burst number n (counted from 0 since the model started) with resp
  task automatic error_on_burst(input int unsigned n, input logic [1:0] resp = RespSlverr);
    forced_resp[n] = resp;
  endtask

  // Answer the first burst that covers the byte address with resp
  longint unsigned error_addresses[$];
  logic [1:0] error_address_resp[$];

  task automatic error_at_address(input longint unsigned addr, input logic [1:0] resp = RespSlverr);
    error_addresses.push_back(addr);
    error_address_resp.push_back(resp);
  endtask

  function automatic int unsigned bursts_seen();
    return burst_count;
  endfunction

  function automatic logic is_written(input longint unsigned addr);
    return mem.exists(addr / BeatBytes);
  endfunction

  function automatic logic [DataW-1:0] read_beat(input longint unsigned addr);
    if (mem.exists(addr / BeatBytes)) begin
      return mem[addr/BeatBytes];
    end
    return 'x;
  endfunction

  function automatic int unsigned outstanding();
    return pending_data.size() + pending_resp.size();
  endfunction

  // Reset tests stop every channel at a chosen point of a burst: after an
  // address that no beat has followed, after a beat that is not the last, or
  // after a last beat, with its response and any later one held back
  bit hold_on_address = 1'b0;
  bit hold_in_data = 1'b0;
  bit hold_on_last = 1'b0;
  bit held = 1'b0;

  task automatic hold_after_address();
    held = 1'b0;
    hold_on_address = 1'b1;
  endtask

  task automatic hold_inside_data();
    held = 1'b0;
    hold_in_data = 1'b1;
  endtask

  task automatic hold_after_data();
    held = 1'b0;
    hold_on_last = 1'b1;
  endtask

  function automatic void hold_now();
    stall_left      = '1;
    hold_on_address = 1'b0;
    hold_in_data    = 1'b0;
    hold_on_last    = 1'b0;
    held            = 1'b1;
  endfunction

  // Head burst of the data channel, its beats taken, and responses owed
  function automatic int unsigned bursts_awaiting_data();
    return pending_data.size();
  endfunction

  function automatic int unsigned head_beats_taken();
    return data_beat;
  endfunction

  function automatic longint unsigned head_address();
    return pending_data.size() == 0 ? 0 : pending_data[0].addr;
  endfunction

  function automatic int unsigned head_beats();
    return pending_data.size() == 0 ? 0 : pending_data[0].beats;
  endfunction

  function automatic int unsigned responses_owed();
    return pending_resp.size() + int'(bvalid);
  endfunction

  // Ready lines are drawn before each edge
  always @(negedge clk) begin
    if (!rst_n || stall_left != 0) begin
      awready <= 1'b0;
      wready  <= 1'b0;
    end else begin
      awready <= ($urandom_range(99) < aw_ready_pct) && (pending_data.size() < MaxBursts);
      wready  <= ($urandom_range(99) < w_ready_pct) && (pending_data.size() != 0);
    end
  end

  always @(posedge clk) begin
    cycles++;
    if (!rst_n) begin
      pending_data.delete();
      pending_resp.delete();
      data_beat = 0;
      bvalid <= 1'b0;
      bid    <= '0;
      bresp  <= RespOkay;
      stall_left = 0;
      resp_delay = 0;
      hold_on_address = 1'b0;
      hold_in_data = 1'b0;
      hold_on_last = 1'b0;
    end else begin
      if (stall_left != 0) begin
        stall_left--;
      end

      // Address
      if (awvalid && awready) begin
        burst_t burst;
        burst.addr   = longint'(awaddr);
        burst.beats  = int'(awlen) + 1;
        burst.id     = awid;
        burst.number = burst_count;
        burst.resp   = forced_resp.exists(burst_count) ? forced_resp[burst_count] : RespOkay;
        for (int k = 0; k < error_addresses.size(); k++) begin
          if (error_addresses[k] >= burst.addr &&
              error_addresses[k] < burst.addr + burst.beats * BeatBytes) begin
            burst.resp = error_address_resp[k];
            error_addresses.delete(k);
            error_address_resp.delete(k);
            break;
          end
        end
        burst_count++;
        if (hold_on_address && pending_data.size() == 0) begin
          hold_now();
        end
        if (awburst != 2'b01 || (1 << awsize) != BeatBytes) begin
          $error("axi_mem: burst %0d at 0x%0h is not INCR of %0d bytes", burst.number, burst.addr,
                 BeatBytes);
        end
        if (burst.addr % BeatBytes != 0) begin
          $error("axi_mem: burst %0d at 0x%0h is not aligned", burst.number, burst.addr);
        end
        if ((burst.addr % PageBytes) + burst.beats * BeatBytes > PageBytes) begin
          $error("axi_mem: burst %0d at 0x%0h of %0d beats crosses a 4 KB boundary", burst.number,
                 burst.addr, burst.beats);
        end
        pending_data.push_back(burst);
        log_bursts.push_back(burst);
      end

      // Data, taken only for a burst whose address has arrived
      if (wvalid && wready) begin
        burst_t burst;
        burst = pending_data[0];
        if (wstrb != '1) begin
          $error("axi_mem: burst %0d beat %0d has strobes 0x%0h", burst.number, data_beat, wstrb);
        end
        mem[burst.addr/BeatBytes+data_beat] = wdata;
        data_beat++;
        if (wlast != (data_beat == burst.beats)) begin
          $error("axi_mem: burst %0d beat %0d of %0d has wlast %0b", burst.number, data_beat,
                 burst.beats, wlast);
        end
        if (data_beat == burst.beats) begin
          burst.last_cycle = cycles;
          void'(pending_data.pop_front());
          pending_resp.push_back(burst);
          data_beat = 0;
          if (hold_on_last) begin
            hold_now();
          end
        end else if (hold_in_data) begin
          hold_now();
        end
      end

      // Responses in order, after a random delay
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end else if (!bvalid && pending_resp.size() != 0 && stall_left == 0 &&
                   cycles >= pending_resp[0].last_cycle + resp_hold) begin
        if (resp_delay == 0) begin
          burst_t burst;
          burst = pending_resp.pop_front();
          bvalid <= 1'b1;
          bid    <= burst.id;
          bresp  <= burst.resp;
          resp_delay = (b_delay_max == 0) ? 0 : $urandom_range(b_delay_max);
        end else begin
          resp_delay--;
        end
      end
    end
  end

endmodule

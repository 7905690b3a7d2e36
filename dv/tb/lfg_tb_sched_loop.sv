// Loop processor stand-in: retires every event after a random delay, answers
// integration queries and reports phase lock for channels under guard
module lfg_tb_sched_loop
  import lfg_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                [NumEngines-1:0]            evt_valid,
    input logic                [NumEngines-1:0][ChanW-1:0] evt_chan,
    input logic                [NumEngines-1:0]            evt_dump,
          lfg_loop_upd_if.loop                             upd,
          lfg_integ_if.loop                                integ,
          lfg_guard_if.loop                                guard
);

  localparam int unsigned GuardLead = 5;

  int unsigned max_delay = 60;
  int unsigned cycle;
  logic [ChanW-1:0] queue_chan[$];
  bit queue_dump[$];
  int unsigned queue_due[$];

  // Integration lengths per channel, set by the test
  logic [PeriodW-1:0] bit_start[NumChannels];
  logic [IntegLenW-1:0] len_old[NumChannels];
  logic [IntegLenW-1:0] len_new[NumChannels];
  int unsigned integ_queries = 0;

  // Guard reports: every dump of a channel with guard_on ends an integration,
  // and the dump numbered fail_at (from 1) reports lock clear
  bit guard_on[NumChannels];
  bit guard_bank[NumChannels];
  int guard_fail_at[NumChannels];
  int guard_count[NumChannels];
  logic [PeriodW-1:0] guard_period[NumChannels];
  logic [ChanW-1:0] pulse_chan[$];
  bit pulse_locked[$];
  int unsigned integ_wait;

  initial begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      bit_start[chan] = '0;
      len_old[chan] = IntegLenW'(1);
      len_new[chan] = IntegLenW'(1);
      guard_on[chan] = 1'b0;
      guard_fail_at[chan] = 0;
      guard_count[chan] = 0;
      guard_period[chan] = '0;
      guard_bank[chan] = 1'b0;
    end
  end

  always @(posedge clk) begin
    upd.upd_valid <= 1'b0;
    upd.retire_valid <= 1'b0;
    guard.valid <= 1'b0;
    integ.ack <= 1'b0;
    if (!rst_n) begin
      queue_chan.delete();
      queue_dump.delete();
      queue_due.delete();
      pulse_chan.delete();
      pulse_locked.delete();
      cycle <= 0;
      integ_wait <= 0;
      upd.upd <= '0;
      upd.retire_chan <= '0;
    end else begin
      cycle <= cycle + 1;
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (evt_valid[engine]) begin
          int unsigned due;
          due = cycle + 1 + $urandom_range(max_delay);
          if (evt_dump[engine] && guard_on[evt_chan[engine]]) begin
            if (due < cycle + GuardLead + 4) due = cycle + GuardLead + 4;
            guard_count[evt_chan[engine]] = guard_count[evt_chan[engine]] + 1;
            pulse_chan.push_back(evt_chan[engine]);
            pulse_locked.push_back(
                guard_count[evt_chan[engine]] != guard_fail_at[evt_chan[engine]]);
          end
          queue_chan.push_back(evt_chan[engine]);
          queue_dump.push_back(evt_dump[engine]);
          queue_due.push_back(due);
        end
      end
      if (pulse_chan.size() > 0) begin
        guard.valid  <= 1'b1;
        guard.chan   <= pulse_chan[0];
        guard.bank   <= guard_bank[pulse_chan[0]];
        guard.period <= guard_period[pulse_chan[0]];
        guard.locked <= pulse_locked[0];
        guard_period[pulse_chan[0]] = guard_period[pulse_chan[0]] + 1;
        void'(pulse_chan.pop_front());
        void'(pulse_locked.pop_front());
      end
      if (queue_due.size() > 0 && queue_due[0] <= cycle) begin
        if (queue_dump[0]) begin
          upd.upd_valid <= 1'b1;
          upd.upd.chan <= queue_chan[0];
          upd.upd.words.car_fw <= $urandom;
          upd.upd.words.code_fw <= $urandom_range(32'h4400_0000);
        end
        upd.retire_valid <= 1'b1;
        upd.retire_chan  <= queue_chan[0];
        void'(queue_chan.pop_front());
        void'(queue_dump.pop_front());
        void'(queue_due.pop_front());
      end

      // Integration query, answered after a few cycles
      if (integ.req && !integ.ack) begin
        if (integ_wait == 0) begin
          integ_wait <= 1 + $urandom_range(4);
        end else if (integ_wait == 1) begin
          integ.ack       <= 1'b1;
          integ.bit_start <= bit_start[integ.chan];
          integ.len_old   <= len_old[integ.chan];
          integ.len_new   <= len_new[integ.chan];
          integ_queries++;
          integ_wait <= 0;
        end else begin
          integ_wait <= integ_wait - 1;
        end
      end
    end
  end

endmodule

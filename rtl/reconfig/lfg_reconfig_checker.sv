// Assertions on the reconfiguration unit, bound into lfg_reconfig
module lfg_reconfig_checker
  import lfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NumChannels-1:0]                 pending,
    input logic [NumChannels-1:0]                 guard_open,
    input logic [NumChannels-1:0]                 lock,
    input logic [NumChannels-1:0][GuardSlotW-1:0] slot,
    input logic [NumChannels-1:0]                 slot_held,
    input logic [ GuardSlots-1:0]                 slot_busy,
    input logic [ GuardSlotW-1:0]                 free_slot,
    input logic [NumChannels-1:0][           3:0] cause,
    input logic [NumChannels-1:0]                 halt,
    input logic [NumChannels-1:0]                 halt_keep,
    input logic [NumChannels-1:0]                 halt_end,
    input logic [NumChannels-1:0]                 kept,

    input logic             accept_valid,
    input logic [ChanW-1:0] accept_chan,
    input logic             accept_guarded,

    input logic                   copy_any,
    input logic [      ChanW-1:0] copy_pick,
    input logic [NumChannels-1:0] copy_pend,
    input logic                   soft_any,
    input logic [      ChanW-1:0] soft_pick,
    input logic [NumChannels-1:0] soft_waiting,
    input logic                   arm_valid,
    input logic                   arm_failed,
    input logic [      ChanW-1:0] arm_chan,
    input logic [NumChannels-1:0] armed,

    input logic                   seq_req,
    input logic                   seq_ack,
    input rseq_kind_e             seq_kind,
    input logic       [ChanW-1:0] seq_chan
);

  // The testbench reads these counts
  int unsigned failures = 0;
  int unsigned accepted = 0;
  int unsigned ended = 0;

  // A fault that fails every cycle would print until the run's time-out, so
  // we end the simulation once the failures pile up
  localparam int unsigned FailureLimit = 1000;

  always @(posedge clk) begin
    if (failures >= FailureLimit) begin
      $fatal(1, "reconfiguration checker: %0d failures, simulation stopped", failures);
    end
  end

  logic [NumChannels-1:0] open_q;
  logic [NumChannels-1:0] guarded_q;
  logic [ GuardSlots-1:0] over_held;

  // A guard slot is taken only when free
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      accept_valid && accept_guarded |-> !slot_busy[free_slot])
  else begin
    failures++;
    $error("guard slot %0d allocated twice", free_slot);
  end

  // Each slot belongs to one channel at most
  always_comb begin
    for (int guard_slot = 0; guard_slot < GuardSlots; guard_slot++) begin
      int holders;
      holders = 0;
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (slot_held[chan] && (slot[chan] == GuardSlotW'(guard_slot))) begin
          holders++;
        end
      end
      over_held[guard_slot] = (holders > 1);
    end
  end

  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) over_held == '0)
  else begin
    failures++;
    $error("a guard slot is held by two channels");
  end

  // Banked registers stay locked while a commit is pending or guarded
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ((pending | guard_open) & ~lock) == '0)
  else begin
    failures++;
    $error("banked registers unlocked during a commit");
  end

  // A halt that keeps the commit leaves it pending and locked until the
  // scheduler completes it or ends it, and only a kept commit is ended so
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (kept & ~(pending & lock)) == '0)
  else begin
    failures++;
    $error("kept commit not pending or not locked");
  end

  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (halt_end & ~kept) == '0)
  else begin
    failures++;
    $error("halt end for a channel whose commit was not kept");
  end

  // Copies and software snapshots are picked a cycle ahead, so the pick must
  // still be waiting when it is used
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      copy_any |-> (copy_pick < ChanW'(NumChannels)) && copy_pend[copy_pick])
  else begin
    failures++;
    $error("copy-forward picked for channel %0d with none pending", copy_pick);
  end

  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      soft_any |-> (soft_pick < ChanW'(NumChannels)) && soft_waiting[soft_pick])
  else begin
    failures++;
    $error("software snapshot picked for channel %0d with none waiting", soft_pick);
  end

  // A failed guard snapshot ends its commit unarmed. The channel of the arm
  // pulse stays in place for the cycle after it.
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      arm_valid && arm_failed |=> !pending[arm_chan] && !armed[arm_chan])
  else begin
    failures++;
    $error("commit of channel %0d still pending after its guard snapshot failed", arm_chan);
  end

  // Sequencer requests are held until taken, except a withdrawn guard snapshot
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      seq_req && !seq_ack && (seq_kind != RSEQ_GUARD_SNAP) |=>
      seq_req && $stable(
      seq_kind
  ) && $stable(
      seq_chan
  ))
  else begin
    failures++;
    $error("sequencer request dropped or changed before it was taken");
  end

  // Every accepted commit ends as completed, aborted or rolled back, and a
  // channel has one commit at a time. Causes: 0 done, 1 aborted, 2 rollback,
  // 3 guard passed.
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      // A core reset ends every commit without a report
      open_q    <= '0;
      guarded_q <= '0;
      accepted = 0;
      ended = 0;
    end else begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (cause[chan][1] || cause[chan][2] || cause[chan][3] ||
            (cause[chan][0] && !guarded_q[chan])) begin
          if (!open_q[chan]) begin
            failures++;
            $error("channel %0d commit ended twice", chan);
          end
          open_q[chan] <= 1'b0;
          ended++;
        end
        if (accept_valid && (accept_chan == ChanW'(chan))) begin
          if (open_q[chan]) begin
            failures++;
            $error("channel %0d accepted a commit while one is open", chan);
          end
          open_q[chan]    <= 1'b1;
          guarded_q[chan] <= accept_guarded;
          accepted++;
        end
      end
    end
  end

  // Cover points. Causes: 2 rollback, 3 guard passed.
  logic [NumChannels-1:0] passed;
  logic [NumChannels-1:0] rolled_back;

  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      passed[chan]      = cause[chan][3];
      rolled_back[chan] = cause[chan][2];
    end
  end

  c_guard_pass :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) passed != '0);
  c_guard_rollback :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) rolled_back != '0);
  c_halt_in_guard :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) (halt & guard_open) != '0);
  c_halt_kept :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) (halt & halt_keep & pending) != '0);
  c_guarded_accept :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) accept_valid && accept_guarded);

endmodule

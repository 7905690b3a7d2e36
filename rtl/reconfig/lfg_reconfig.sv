// Reconfiguration unit: commit state, guard windows, rollbacks and snapshots
//
// We keep the state of every channel's commit from its acceptance in the
// scheduler to its end, arm commits one at a time, and watch the lock flag
// after each complete integration of an open guard window.
module lfg_reconfig
  import lfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lfg_sched_rcfg_if.rcfg      sched,
    lfg_bank_if.rcfg            bank,
    lfg_guard_if.rcfg           guard,
    lfg_integ_if.rcfg           integ,
    lfg_code_query_if.requester query,
    lfg_rcfg_seq_if.rcfg        seq,
    lfg_reg_if.unit             reg_bus
);

  localparam int unsigned Channels = NumChannels;
  localparam int unsigned AddrW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned ResultW = 15;
  localparam int unsigned CountW = 8;
  localparam int unsigned TailW = 8;
  localparam int unsigned RbDepth = GuardSlots;
  localparam int unsigned RbPtrW = $clog2(RbDepth);
  localparam int unsigned ChanPadW = 2 ** ChanW;

  // Units copy a flipped bank within a few cycles, and the loop processor once
  // the channel's events have left its pipeline of about 53 cycles, so the
  // lock outlasts the last copy pulse by this many cycles.
  localparam logic [TailW-1:0] CopyTail = 8'd64;

  // Outcomes and causes as RESULT and STATUS show them
  localparam logic [2:0] OutCommitted = 3'd1;
  localparam logic [2:0] OutPassed = 3'd2;
  localparam logic [2:0] OutRolledBack = 3'd3;
  localparam logic [2:0] OutAborted = 3'd4;
  localparam int unsigned CauseDone = 0;
  localparam int unsigned CauseAborted = 1;
  localparam int unsigned CauseRollback = 2;
  localparam int unsigned CausePassed = 3;
  localparam logic [2:0] CauseSnapFailed = 3'd5;

  typedef struct packed {
    logic [ChanW-1:0]      chan;
    logic [GuardSlotW-1:0] slot;
    logic [BlockW-1:0]     block;
    logic                  bank;
  } rollback_t;

  // Channel state
  logic       [  Channels-1:0]                 pending_q;
  logic       [  Channels-1:0]                 armed_q;
  logic       [  Channels-1:0]                 guarded_q;
  logic       [  Channels-1:0]                 guard_q;
  logic       [  Channels-1:0]                 window_q;
  logic       [  Channels-1:0]                 pass_wait_q;
  logic       [  Channels-1:0]                 rollback_q;
  logic       [  Channels-1:0]                 rb_abort_q;
  logic       [  Channels-1:0][           2:0] rb_cause_q;
  logic       [  Channels-1:0]                 kept_q;
  logic       [  Channels-1:0][           2:0] kept_cause_q;
  logic       [  Channels-1:0]                 kept_now;
  logic       [  Channels-1:0][           2:0] kept_cause;
  logic       [  Channels-1:0]                 new_bank_q;
  logic       [  Channels-1:0][GuardSlotW-1:0] slot_q;
  logic       [  Channels-1:0]                 slot_held_q;
  logic       [  Channels-1:0]                 lock_q;
  logic       [  Channels-1:0]                 tail_q;
  logic       [  Channels-1:0]                 copy_pend_q;
  logic       [  Channels-1:0]                 soft_q;
  logic       [  Channels-1:0]                 soft_sent_q;
  logic       [  Channels-1:0][   ResultW-1:0] result_q;
  logic       [  Channels-1:0][           3:0] cause_q;
  logic       [     TailW-1:0]                 tail_timer_q;

  // Guard slots
  logic       [GuardSlots-1:0]                 slot_busy_q;
  logic       [GuardSlots-1:0][    CountW-1:0] slot_count_q;
  logic       [GuardSlots-1:0][    CountW-1:0] slot_len_q;
  logic       [GuardSlots-1:0]                 slot_ring_q;
  logic       [GuardSlotW-1:0]                 free_slot;
  logic       [GuardSlots-1:0]                 slot_release;

  // Events of this cycle, per channel
  logic       [  Channels-1:0]                 accept_hit;
  logic       [  Channels-1:0]                 arm_hit;
  logic       [  Channels-1:0]                 guard_hit;
  logic       [  Channels-1:0]                 retire_hit;
  logic       [  Channels-1:0]                 rb_done_hit;
  logic       [  Channels-1:0]                 soft_hit;
  logic       [  Channels-1:0]                 soft_done_hit;
  logic       [  Channels-1:0]                 soft_load_hit;
  logic       [  Channels-1:0]                 free_chan;
  logic       [  Channels-1:0]                 copy_take;
  logic       [  Channels-1:0]                 copy_left;
  logic                                        copy_any_q;
  logic       [     ChanW-1:0]                 copy_pick_q;
  logic       [  Channels-1:0]                 soft_left;
  logic       [  Channels-1:0]                 soft_rest;
  logic                                        soft_taken;
  logic                                        soft_any_q;
  logic       [     ChanW-1:0]                 soft_pick_q;

  // Per-channel state padded to a power of two for index mux trees
  logic       [  ChanPadW-1:0][GuardSlotW-1:0] slot_padded;
  logic       [  ChanPadW-1:0]                 new_bank_padded;
  logic       [  ChanPadW-1:0]                 window_padded;
  logic       [  ChanPadW-1:0]                 pass_wait_padded;
  logic       [  ChanPadW-1:0]                 rollback_padded;
  logic       [  ChanPadW-1:0]                 halt_padded;
  logic       [  ChanPadW-1:0][           7:0] len_padded;
  logic       [  ChanPadW-1:0]                 ring_padded;

  // Guard pulse
  logic                                        g_window;
  logic                                        g_bank;
  logic                                        g_halt;
  logic       [GuardSlotW-1:0]                 g_slot;
  logic       [    CountW-1:0]                 g_count_next;
  logic                                        g_counted;
  logic                                        g_pass;
  logic                                        g_fail;
  logic                                        rb_hold_valid_q;
  logic       [     ChanW-1:0]                 rb_hold_chan_q;
  logic                                        rb_release_valid_q;
  logic       [     ChanW-1:0]                 rb_release_chan_q;
  logic                                        decide_wr_q;
  logic       [     ChanW-1:0]                 decide_chan_q;
  logic       [   PeriodW-1:0]                 decide_period_q;

  // Rollbacks waiting for the sequencer. A rollback holds the channel before
  // the block after the deciding dump, where the sequencer restores the guard
  // image.
  rollback_t  [   RbDepth-1:0]                 rb_fifo_q;
  logic       [    RbPtrW-1:0]                 rb_head_q;
  logic       [    RbPtrW-1:0]                 rb_tail_q;
  logic       [      RbPtrW:0]                 rb_count_q;
  logic                                        rb_push;
  logic                                        rb_pop;
  rollback_t                                   rb_entry;

  // Sequencer requests
  logic                                        seq_req_q;
  rseq_kind_e                                  seq_kind_q;
  logic       [     ChanW-1:0]                 seq_chan_q;
  logic       [GuardSlotW-1:0]                 seq_slot_q;
  logic                                        seq_ring_q;
  logic       [    BlockW-1:0]                 seq_block_q;
  logic                                        seq_bank_q;
  logic                                        seq_load;
  logic                                        seq_taken;
  logic                                        soft_any;
  logic       [     ChanW-1:0]                 soft_first;
  logic                                        cancel_q;
  logic       [     ChanW-1:0]                 cancel_chan_q;

  // Copies
  logic                                        flip_copy_now;
  logic       [     ChanW-1:0]                 copy_first;
  logic                                        copy_own;

  // Arming
  logic       [  Channels-1:0]                 waiting;
  logic                                        arm_busy;
  logic       [     ChanW-1:0]                 arm_chan;
  logic                                        arm_valid;
  logic                                        arm_failed;
  logic                                        arm_taken;
  logic       [  Channels-1:0]                 arm_fail_hit;
  logic       [   PeriodW-1:0]                 arm_period;
  logic       [   SecIdxW-1:0]                 arm_sec;
  logic                                        beff_rd;
  logic       [     ChanW-1:0]                 beff_chan;
  logic       [    BlockW-1:0]                 beff;
  logic                                        snap_req;
  logic       [    BlockW-1:0]                 snap_block;
  logic                                        snap_sent;
  logic                                        snap_done;
  logic                                        snap_cancel;

  // Registers
  logic       [  Channels-1:0][           7:0] guard_len;
  logic       [  Channels-1:0]                 guard_ring;
  logic                                        soft_req;
  logic       [     ChanW-1:0]                 soft_chan;
  logic       [GuardSlotW-1:0]                 arm_slot;
  logic                                        arm_ring;
  logic                                        arm_old_bank;
  logic       [           7:0]                 accept_len;
  logic                                        accept_ring;

  function automatic logic [ChanW-1:0] lowest(input logic [Channels-1:0] vector);
    logic [ChanW-1:0] index;
    index = '0;
    for (int bit_index = Channels - 1; bit_index >= 0; bit_index--) begin
      if (vector[bit_index]) begin
        index = ChanW'(bit_index);
      end
    end
    return index;
  endfunction

  // Lowest free guard slot
  always_comb begin
    free_slot = '0;
    for (int slot = GuardSlots - 1; slot >= 0; slot--) begin
      if (!slot_busy_q[slot]) begin
        free_slot = GuardSlotW'(slot);
      end
    end
  end

  always_comb begin
    slot_padded      = '0;
    new_bank_padded  = '0;
    window_padded    = '0;
    pass_wait_padded = '0;
    rollback_padded  = '0;
    halt_padded      = '0;
    len_padded       = '0;
    ring_padded      = '0;
    for (int chan = 0; chan < Channels; chan++) begin
      slot_padded[chan]      = slot_q[chan];
      new_bank_padded[chan]  = new_bank_q[chan];
      window_padded[chan]    = window_q[chan];
      pass_wait_padded[chan] = pass_wait_q[chan];
      rollback_padded[chan]  = rollback_q[chan];
      halt_padded[chan]      = sched.halt[chan];
      len_padded[chan]       = guard_len[chan];
      ring_padded[chan]      = guard_ring[chan];
    end
  end

  // Guard configuration of the accepted channel
  assign accept_len   = len_padded[sched.accept_chan];
  assign accept_ring  = ring_padded[sched.accept_chan];

  // Guard slot of the channel being armed
  assign arm_slot     = slot_padded[arm_chan];
  assign arm_old_bank = !new_bank_padded[arm_chan];
  assign arm_ring     = slot_ring_q[arm_slot];

  // Guard pulse: only complete integrations in the new bank of an open
  // window count, the deciding one included, and a halt in the same cycle
  // wins over the decision
  always_comb begin
    g_window = window_padded[guard.chan] && !pass_wait_padded[guard.chan] &&
        !rollback_padded[guard.chan];
    g_bank = (guard.chan < ChanW'(Channels)) && (guard.bank == new_bank_padded[guard.chan]);
    g_halt = halt_padded[guard.chan];
    g_slot = slot_padded[guard.chan];
    g_count_next = slot_count_q[0] + 1'b1;
    g_pass = 1'b0;
    for (int slot = 0; slot < GuardSlots; slot++) begin
      if (g_slot == GuardSlotW'(slot)) begin
        g_count_next = slot_count_q[slot] + 1'b1;
        g_pass = (g_count_next >= slot_len_q[slot]);
      end
    end
    g_counted = guard.valid && g_window && g_bank && !g_halt;
    g_pass    = g_counted && guard.locked && g_pass;
    g_fail    = g_counted && !guard.locked;
  end

  // Per-channel events
  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      kept_now[chan] = kept_q[chan] || sched.halt[chan];
      kept_cause[chan] = kept_q[chan] ? kept_cause_q[chan] : sched.halt_cause[chan];
      accept_hit[chan] = sched.accept_valid && (sched.accept_chan == ChanW'(chan));
      arm_hit[chan] = arm_taken && (arm_chan == ChanW'(chan));
      arm_fail_hit[chan] = arm_valid && arm_failed && (arm_chan == ChanW'(chan));
      guard_hit[chan] = guard.chan == ChanW'(chan);
      retire_hit[chan] = sched.retire_valid && (sched.retire_chan == ChanW'(chan));
      rb_done_hit[chan] = seq.done && (seq.done_kind == RSEQ_ROLLBACK) &&
          (seq.done_chan == ChanW'(chan)) && rollback_q[chan];
      soft_hit[chan] = soft_req && (soft_chan == ChanW'(chan));
      soft_done_hit[chan] = seq.done && (seq.done_kind == RSEQ_SOFT_SNAP) &&
          (seq.done_chan == ChanW'(chan));
      soft_load_hit[chan] = soft_taken && (soft_first == ChanW'(chan));
    end
  end

  // Copy-forwards, one per cycle, after any copy that goes with a start. The
  // lowest pending channel is picked a cycle ahead to keep the priority
  // encoder off the bank ports, and a pending copy is only ever cleared here.
  assign flip_copy_now = bank.flip_valid && sched.flip_copy;
  assign copy_first    = copy_pick_q;
  assign copy_own      = copy_any_q && !flip_copy_now;

  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      copy_take[chan] = copy_own && (copy_first == ChanW'(chan));
    end
  end

  assign copy_left = copy_pend_q & ~copy_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_any_q  <= 1'b0;
      copy_pick_q <= '0;
    end else begin
      copy_any_q  <= (copy_left != '0);
      copy_pick_q <= lowest(copy_left);
    end
  end

  assign bank.copy_valid = flip_copy_now || copy_own;
  assign bank.copy_chan  = flip_copy_now ? bank.flip_chan : copy_first;
  assign bank.lock       = lock_q;

  // Channel state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q    <= '0;
      armed_q      <= '0;
      guarded_q    <= '0;
      guard_q      <= '0;
      window_q     <= '0;
      pass_wait_q  <= '0;
      rollback_q   <= '0;
      rb_abort_q   <= '0;
      rb_cause_q   <= '0;
      kept_q       <= '0;
      kept_cause_q <= '0;
      new_bank_q   <= '0;
      slot_q       <= '0;
      slot_held_q  <= '0;
      lock_q       <= '0;
      tail_q       <= '0;
      copy_pend_q  <= '0;
      soft_q       <= '0;
      soft_sent_q  <= '0;
      result_q     <= '0;
      cause_q      <= '0;
      free_chan    <= '0;
    end else begin
      for (int chan = 0; chan < Channels; chan++) begin
        cause_q[chan]   <= '0;
        free_chan[chan] <= 1'b0;

        // Acceptance
        if (accept_hit[chan]) begin
          pending_q[chan]   <= 1'b1;
          armed_q[chan]     <= 1'b0;
          guarded_q[chan]   <= sched.accept_guarded;
          guard_q[chan]     <= sched.accept_guarded;
          new_bank_q[chan]  <= !bank.active[chan];
          lock_q[chan]      <= 1'b1;
          tail_q[chan]      <= 1'b0;
          slot_held_q[chan] <= sched.accept_guarded;
          if (sched.accept_guarded) begin
            slot_q[chan] <= free_slot;
          end
        end

        // Arming
        if (arm_hit[chan] && pending_q[chan]) begin
          armed_q[chan] <= 1'b1;
        end

        // A failed guard snapshot ends the commit before its switch, so the
        // old bank stays active and nothing is copied forward
        if (arm_fail_hit[chan] && pending_q[chan]) begin
          cause_q[chan][CauseAborted] <= 1'b1;
          result_q[chan] <= {CountW'(0), 1'b1, CauseSnapFailed, OutAborted};
          pending_q[chan] <= 1'b0;
          armed_q[chan] <= 1'b0;
          guard_q[chan] <= 1'b0;
          guarded_q[chan] <= 1'b0;
          slot_held_q[chan] <= 1'b0;
          free_chan[chan] <= slot_held_q[chan];
          lock_q[chan] <= 1'b0;
        end

        // Completion at the write-back after the switch. A halt kept for the
        // commit, or one in the completion cycle, then ends only the guard
        // window that opens here.
        if (sched.complete[chan] && pending_q[chan]) begin
          pending_q[chan] <= 1'b0;
          armed_q[chan] <= 1'b0;
          kept_q[chan] <= 1'b0;
          cause_q[chan][CauseDone] <= 1'b1;
          if (kept_now[chan] && guarded_q[chan]) begin
            cause_q[chan][CauseAborted] <= 1'b1;
            result_q[chan] <= {CountW'(0), 1'b1, kept_cause[chan], OutAborted};
            guard_q[chan] <= 1'b0;
            guarded_q[chan] <= 1'b0;
            slot_held_q[chan] <= 1'b0;
            free_chan[chan] <= slot_held_q[chan];
            copy_pend_q[chan] <= 1'b1;
          end else if (guarded_q[chan]) begin
            result_q[chan] <= {CountW'(0), 1'b1, 3'd0, OutCommitted};
            window_q[chan] <= 1'b1;
          end else begin
            result_q[chan] <= {CountW'(0), 1'b0, 3'd0, OutCommitted};
            copy_pend_q[chan] <= 1'b1;
          end
        end

        // Guard decisions
        if (guard_hit[chan] && g_pass) begin
          pass_wait_q[chan] <= 1'b1;
        end
        if (guard_hit[chan] && g_fail) begin
          rollback_q[chan] <= 1'b1;
          rb_abort_q[chan] <= 1'b0;
          window_q[chan]   <= 1'b0;
        end

        // A pass shows in the retire cycle of its dump
        if (retire_hit[chan] && pass_wait_q[chan]) begin
          pass_wait_q[chan] <= 1'b0;
          window_q[chan] <= 1'b0;
          guard_q[chan] <= 1'b0;
          guarded_q[chan] <= 1'b0;
          slot_held_q[chan] <= 1'b0;
          free_chan[chan] <= 1'b1;
          copy_pend_q[chan] <= 1'b1;
          cause_q[chan][CausePassed] <= 1'b1;
          result_q[chan] <= {slot_count_q[slot_q[chan]], 1'b1, 3'd0, OutPassed};
        end

        // Rollback written by the sequencer. The copy-forward waits for the
        // flip back, which the scheduler makes in the cycle of the release.
        if (rb_done_hit[chan]) begin
          rollback_q[chan] <= 1'b0;
          guard_q[chan] <= 1'b0;
          guarded_q[chan] <= 1'b0;
          slot_held_q[chan] <= 1'b0;
          free_chan[chan] <= 1'b1;
          if (rb_abort_q[chan]) begin
            cause_q[chan][CauseAborted] <= 1'b1;
            result_q[chan] <= {slot_count_q[slot_q[chan]], 1'b1, rb_cause_q[chan], OutAborted};
          end else begin
            cause_q[chan][CauseRollback] <= 1'b1;
            result_q[chan] <= {slot_count_q[slot_q[chan]], 1'b1, 3'd0, OutRolledBack};
          end
        end

        if (rb_release_valid_q && (rb_release_chan_q == ChanW'(chan))) begin
          copy_pend_q[chan] <= 1'b1;
        end

        // Halts end a pending commit or an open guard window, and let a
        // rollback that has been decided finish. A commit whose switch burst
        // has issued is kept until the scheduler completes it or reports that
        // the burst in flight held no switch dump.
        if (sched.halt[chan] && !(sched.complete[chan] && pending_q[chan]) && !kept_q[chan]) begin
          if (rollback_q[chan]) begin
            rb_abort_q[chan] <= 1'b1;
            rb_cause_q[chan] <= sched.halt_cause[chan];
          end else if (pending_q[chan] && sched.halt_keep[chan]) begin
            kept_q[chan] <= 1'b1;
            kept_cause_q[chan] <= sched.halt_cause[chan];
          end else if (pending_q[chan] || guard_q[chan]) begin
            cause_q[chan][CauseAborted] <= 1'b1;
            result_q[chan] <= {
              slot_held_q[chan] ? slot_count_q[slot_q[chan]] : CountW'(0),
              guarded_q[chan],
              sched.halt_cause[chan],
              OutAborted
            };
            pending_q[chan] <= 1'b0;
            armed_q[chan] <= 1'b0;
            guard_q[chan] <= 1'b0;
            guarded_q[chan] <= 1'b0;
            window_q[chan] <= 1'b0;
            pass_wait_q[chan] <= 1'b0;
            slot_held_q[chan] <= 1'b0;
            free_chan[chan] <= slot_held_q[chan];
            if (pending_q[chan]) begin
              lock_q[chan] <= 1'b0;
            end else begin
              copy_pend_q[chan] <= 1'b1;
            end
          end
        end

        if (sched.halt_end[chan] && kept_q[chan] && pending_q[chan]) begin
          kept_q[chan] <= 1'b0;
          cause_q[chan][CauseAborted] <= 1'b1;
          result_q[chan] <= {CountW'(0), guarded_q[chan], kept_cause_q[chan], OutAborted};
          pending_q[chan] <= 1'b0;
          armed_q[chan] <= 1'b0;
          guard_q[chan] <= 1'b0;
          guarded_q[chan] <= 1'b0;
          slot_held_q[chan] <= 1'b0;
          free_chan[chan] <= slot_held_q[chan];
          lock_q[chan] <= 1'b0;
        end

        // Copies and the lock tail
        if (copy_take[chan]) begin
          copy_pend_q[chan] <= 1'b0;
          tail_q[chan] <= 1'b1;
        end else if (tail_q[chan] && (tail_timer_q == '0) && !accept_hit[chan]) begin
          tail_q[chan] <= 1'b0;
          lock_q[chan] <= 1'b0;
        end

        // Software snapshots
        if (soft_hit[chan]) begin
          soft_q[chan] <= 1'b1;
        end else if (soft_done_hit[chan]) begin
          soft_q[chan] <= 1'b0;
          soft_sent_q[chan] <= 1'b0;
        end
        if (soft_load_hit[chan]) begin
          soft_sent_q[chan] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_timer_q <= '0;
    end else if (copy_own) begin
      tail_timer_q <= CopyTail;
    end else if (tail_timer_q != '0) begin
      tail_timer_q <= tail_timer_q - 1'b1;
    end
  end

  // Guard slots. Frees are registered, so a slot is taken again at the
  // earliest one cycle after its release.
  always_comb begin
    for (int slot = 0; slot < GuardSlots; slot++) begin
      slot_release[slot] = 1'b0;
      for (int chan = 0; chan < Channels; chan++) begin
        if (free_chan[chan] && (slot_q[chan] == GuardSlotW'(slot))) begin
          slot_release[slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_q  <= '0;
      slot_count_q <= '0;
      slot_len_q   <= '0;
      slot_ring_q  <= '0;
    end else begin
      for (int slot = 0; slot < GuardSlots; slot++) begin
        if (slot_release[slot]) begin
          slot_busy_q[slot] <= 1'b0;
        end
        if (sched.accept_valid && sched.accept_guarded && (free_slot == GuardSlotW'(slot))) begin
          slot_busy_q[slot]  <= 1'b1;
          slot_count_q[slot] <= '0;
          slot_len_q[slot]   <= accept_len;
          slot_ring_q[slot]  <= accept_ring;
        end else if (g_counted && (g_slot == GuardSlotW'(slot))) begin
          slot_count_q[slot] <= g_count_next;
        end
      end
    end
  end

  // Rollback hold, decision period and the flip back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_hold_valid_q    <= 1'b0;
      rb_hold_chan_q     <= '0;
      rb_release_valid_q <= 1'b0;
      rb_release_chan_q  <= '0;
      decide_wr_q        <= 1'b0;
      decide_chan_q      <= '0;
      decide_period_q    <= '0;
    end else begin
      rb_hold_valid_q    <= g_fail;
      rb_hold_chan_q     <= guard.chan;
      rb_release_valid_q <= (rb_done_hit != '0);
      rb_release_chan_q  <= seq.done_chan;
      decide_wr_q        <= g_fail || g_pass;
      decide_chan_q      <= guard.chan;
      decide_period_q    <= guard.period;
    end
  end

  assign sched.rb_hold_valid    = rb_hold_valid_q;
  assign sched.rb_hold_chan     = rb_hold_chan_q;
  assign sched.rb_release_valid = rb_release_valid_q;
  assign sched.rb_release_chan  = rb_release_chan_q;

  // Rollbacks wait here for the sequencer, at most one per guard slot
  always_comb begin
    rb_entry.chan = sched.rb_block_chan;
    rb_entry.block = sched.rb_block;
    rb_entry.slot = slot_padded[sched.rb_block_chan];
    rb_entry.bank  = (sched.rb_block_chan < ChanW'(Channels)) &&
        !new_bank_padded[sched.rb_block_chan];
  end

  assign rb_push = sched.rb_block_valid;
  assign rb_pop  = seq_load && (rb_count_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_head_q  <= '0;
      rb_tail_q  <= '0;
      rb_count_q <= '0;
    end else begin
      if (rb_push) begin
        rb_fifo_q[rb_tail_q] <= rb_entry;
        rb_tail_q            <= rb_tail_q + 1'b1;
      end
      if (rb_pop) begin
        rb_head_q <= rb_head_q + 1'b1;
      end
      rb_count_q <= rb_count_q + (RbPtrW + 1)'(rb_push) - (RbPtrW + 1)'(rb_pop);
    end
  end

  // Software snapshots are picked a cycle ahead like the copies. Both next
  // picks, with and without the channel loaded now, are formed in parallel,
  // because the load decision comes late from the scheduler through arming.
  assign soft_any   = soft_any_q;
  assign soft_first = soft_pick_q;
  assign soft_taken = seq_load && !(rb_count_q != '0) && !snap_req && soft_any;
  assign soft_left  = soft_q & ~soft_sent_q;
  assign soft_rest  = soft_left & ~(Channels'(1) << soft_first);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_any_q  <= 1'b0;
      soft_pick_q <= '0;
    end else if (soft_taken) begin
      soft_any_q  <= (soft_rest != '0);
      soft_pick_q <= lowest(soft_rest);
    end else begin
      soft_any_q  <= (soft_left != '0);
      soft_pick_q <= lowest(soft_left);
    end
  end

  // Sequencer requests, one at a time: rollbacks first, then guard snapshots,
  // then software snapshots
  assign seq_load  = !seq_req_q && ((rb_count_q != '0) || snap_req || soft_any);
  assign seq_taken = seq_req_q && seq.ack;
  assign snap_sent = seq_taken && (seq_kind_q == RSEQ_GUARD_SNAP);
  assign snap_done = seq.done && (seq.done_kind == RSEQ_GUARD_SNAP) && (seq.done_chan == arm_chan);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_req_q     <= 1'b0;
      seq_kind_q    <= RSEQ_GUARD_SNAP;
      seq_chan_q    <= '0;
      seq_slot_q    <= '0;
      seq_ring_q    <= 1'b0;
      seq_block_q   <= '0;
      seq_bank_q    <= 1'b0;
      cancel_q      <= 1'b0;
      cancel_chan_q <= '0;
    end else begin
      cancel_q      <= snap_cancel;
      cancel_chan_q <= arm_chan;
      if (seq_load) begin
        seq_req_q <= 1'b1;
        if (rb_count_q != '0) begin
          seq_kind_q  <= RSEQ_ROLLBACK;
          seq_chan_q  <= rb_fifo_q[rb_head_q].chan;
          seq_slot_q  <= rb_fifo_q[rb_head_q].slot;
          seq_ring_q  <= 1'b0;
          seq_block_q <= rb_fifo_q[rb_head_q].block;
          seq_bank_q  <= rb_fifo_q[rb_head_q].bank;
        end else if (snap_req) begin
          seq_kind_q  <= RSEQ_GUARD_SNAP;
          seq_chan_q  <= arm_chan;
          seq_slot_q  <= arm_slot;
          seq_ring_q  <= arm_ring;
          seq_bank_q  <= arm_old_bank;
          seq_block_q <= snap_block;
        end else begin
          seq_kind_q  <= RSEQ_SOFT_SNAP;
          seq_chan_q  <= soft_first;
          seq_slot_q  <= '0;
          seq_ring_q  <= 1'b1;
          seq_block_q <= '0;
          seq_bank_q  <= 1'b0;
        end
      end else if (seq_taken) begin
        seq_req_q <= 1'b0;
      end else if (seq_req_q && (seq_kind_q == RSEQ_GUARD_SNAP) && snap_cancel) begin
        // A guard snapshot not yet taken is withdrawn when its channel halts
        seq_req_q <= 1'b0;
      end
    end
  end

  assign seq.req         = seq_req_q;
  assign seq.kind        = seq_kind_q;
  assign seq.chan        = seq_chan_q;
  assign seq.slot        = seq_slot_q;
  assign seq.to_ring     = seq_ring_q;
  assign seq.block       = seq_block_q;
  assign seq.bank        = seq_bank_q;
  assign seq.cancel      = cancel_q;
  assign seq.cancel_chan = cancel_chan_q;

  // B_eff of every pending commit
  lfg_ram_2p #(
      .DEPTH(Channels),
      .WIDTH(BlockW)
  ) u_beff_ram (
      .clk    (clk),
      .rd_en  (beff_rd),
      .rd_addr(AddrW'(beff_chan)),
      .rd_data(beff),
      .wr_en  (sched.accept_valid),
      .wr_addr(AddrW'(sched.accept_chan)),
      .wr_data(sched.accept_block)
  );

  // Arming
  assign waiting = pending_q & ~armed_q & sched.commit_parked;

  lfg_reconfig_arm #(
      .Channels(Channels)
  ) u_arm (
      .clk          (clk),
      .rst_n        (rst_n),
      .waiting      (waiting),
      .halt         (sched.halt),
      .active       (bank.active),
      .guarded      (guarded_q),
      .busy         (arm_busy),
      .beff_rd      (beff_rd),
      .beff_chan    (beff_chan),
      .beff         (beff),
      .ctx_req      (sched.ctx_req),
      .ctx_valid    (sched.ctx_valid),
      .ctx_code     (sched.ctx_code),
      .ctx_code_frac(sched.ctx_code_frac),
      .ctx_code_fw  (sched.ctx_code_fw),
      .integ        (integ),
      .query        (query),
      .snap_req     (snap_req),
      .snap_block   (snap_block),
      .snap_sent    (snap_sent),
      .snap_done    (snap_done),
      .snap_failed  (seq.done_err),
      .snap_cancel  (snap_cancel),
      .arm_valid    (arm_valid),
      .arm_failed   (arm_failed),
      .arm_chan     (arm_chan),
      .arm_period   (arm_period),
      .arm_sec      (arm_sec)
  );

  // The arming state is read only by the bound checker, and the channel's
  // upper bits go unused in the reduced build
  logic unused_arm;
  assign unused_arm           = ^{arm_busy, beff_chan};

  assign sched.ctx_chan       = arm_chan;
  // The arm pulse is registered, so a halt in the same cycle wins over it. A
  // failed guard snapshot also pulses arm_valid, which releases the hold,
  // while armed stays low so that no burst carries the switch.
  assign arm_taken            = arm_valid && !arm_failed && !halt_padded[arm_chan];
  assign sched.arm_valid      = arm_valid;
  assign sched.arm_chan       = arm_chan;
  assign sched.arm_period     = arm_period;
  assign sched.arm_sec        = arm_sec;

  // Views for the scheduler
  assign sched.refuse_commit  = pending_q | guard_q | lock_q | rollback_q;
  assign sched.refuse_restore = pending_q | guard_q | rollback_q;
  assign sched.slot_free      = (slot_busy_q != '1);
  assign sched.pending        = pending_q;
  assign sched.guard_open     = guard_q;
  assign sched.armed          = armed_q & pending_q;
  assign sched.cause_set      = cause_q;

  // Registers
  lfg_reconfig_regs #(
      .Channels(Channels)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .req           (reg_bus.req),
      .write         (reg_bus.write),
      .addr          (reg_bus.addr),
      .wdata         (reg_bus.wdata),
      .wstrb         (reg_bus.wstrb),
      .ack           (reg_bus.ack),
      .rdata         (reg_bus.rdata),
      .err           (reg_bus.err),
      .guard_len     (guard_len),
      .guard_ring    (guard_ring),
      .soft_req      (soft_req),
      .soft_chan     (soft_chan),
      .pending       (pending_q),
      .armed         (armed_q & pending_q),
      .switched      (sched.switched),
      .guard_open    (guard_q),
      .soft_snap     (soft_q),
      .rollback      (rollback_q),
      .rate_change   (sched.rate_change),
      .slot          (slot_q),
      .slot_held     (slot_held_q),
      .slot_count    (slot_count_q),
      .result        (result_q),
      .target_wr     (arm_taken),
      .target_chan   (arm_chan),
      .target_period (arm_period),
      .decide_wr     (decide_wr_q),
      .decide_chan   (decide_chan_q),
      .decide_period (decide_period_q),
      .rollback_wr   (sched.rb_block_valid),
      .rollback_chan (sched.rb_block_chan),
      .rollback_block(sched.rb_block)
  );

endmodule

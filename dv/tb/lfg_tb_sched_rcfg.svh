// Commit reference, sequencer and code generator stand-ins and the commit
// tests of the scheduler testbench, included into lfg_tb_chan_sched

  // Reference commit state per channel
  typedef enum int {
    REF_NONE,
    REF_PENDING,
    REF_ARMED,
    REF_GUARD,
    REF_ROLLBACK,
    REF_KEPT
  } ref_state_e;

  ref_state_e ref_state[NumChannels];
  bit ref_guarded[NumChannels];
  bit ref_active[NumChannels];
  bit ref_switched[NumChannels];
  longint unsigned ref_beff[NumChannels];
  logic [PeriodW-1:0] ref_pt[NumChannels];
  logic [SecIdxW-1:0] ref_sec[NumChannels];
  rate_change_e ref_rate[NumChannels];
  int ref_new_engine[NumChannels];
  int ref_old_engine[NumChannels];
  logic [SpacingW-1:0] ref_new_spacing[NumChannels];
  bit ref_new_boc[NumChannels];
  int ref_guard_len[NumChannels];
  int ref_count[NumChannels];
  longint unsigned ref_rb_block[NumChannels];
  logic [PeriodW-1:0] ref_decide[NumChannels];
  int ref_outcome[NumChannels];
  int ref_slot[NumChannels];
  bit ref_out_sw[NumChannels];
  bit ref_kept_pending[NumChannels];
  bit ref_rb_halted[NumChannels];
  bit ref_switch_wb[NumChannels];
  int halts_kept = 0;
  int commits_done = 0;
  int unsigned ref_done_cycle[NumChannels];
  int arms_seen = 0;
  int switch_migrations = 0;

  // Code and secondary lengths per channel and bank, for the code query
  int code_len_ref[NumChannels][2];
  int sec_len_ref[NumChannels][2];

  // Sequencer stand-in
  rseq_kind_e seq_kind_q[$];
  int seq_chan_q[$];
  int seq_slot_q[$];
  bit seq_ring_q[$];
  longint unsigned seq_block_q[$];
  bit seq_bank_q[$];
  int soft_delay = 20;
  int snap_fail_chan = -1;
  int guard_snaps = 0;
  int rollbacks_served = 0;
  int soft_served = 0;
  bit seq_pause = 1'b0;
  bit seq_ack_off = 1'b0;
  int rb_service_delay = 0;
  bit rb_in_service = 1'b0;

  initial begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      ref_state[chan] = REF_NONE;
      ref_active[chan] = 1'b0;
      code_len_ref[chan][0] = 1023;
      code_len_ref[chan][1] = 1023;
      sec_len_ref[chan][0] = 1;
      sec_len_ref[chan][1] = 1;
    end
  end

  function automatic bit period_reached(input logic [PeriodW-1:0] period,
                                        input logic [PeriodW-1:0] target);
    logic [PeriodW-1:0] diff;
    diff = period - target;
    return !diff[PeriodW-1];
  endfunction

  // Outside the legal lengths the product takes the place of the least
  // common multiple
  function automatic longint unsigned lcm_ref(input int a, input int b);
    longint unsigned value;
    if (!(a inside {1, 2, 4, 5, 10, 20}) || !(b inside {1, 2, 4, 5, 10, 20})) begin
      return longint'(a) * longint'(b);
    end
    value = 1;
    while ((value % a) != 0 || (value % b) != 0) value++;
    return value;
  endfunction

  function automatic logic [FreqW-1:0] conv_ref(input rate_change_e rate,
                                                input logic [FreqW-1:0] word);
    longint unsigned value;
    if (rate == RATE_UP) begin
      value = longint'(word) * 10;
      if (value > 64'h4400_0000) value = 64'h4400_0000;
      return FreqW'(value);
    end
    value = (longint'(word) * 64'h1999_999A) >> 32;
    return FreqW'(value);
  endfunction

  // Target period and its secondary index, from the state at B_eff
  task automatic ref_target(input int chan, input eng_state_t state, input loop_words_t words,
                            output logic [PeriodW-1:0] target, output logic [SecIdxW-1:0] sec);
    int old_bank;
    int new_bank;
    int wrap;
    logic [PeriodW-1:0] first;
    logic [PeriodW-1:0] offset;
    longint unsigned multiple;
    old_bank = ref_active[chan];
    new_bank = !ref_active[chan];
    wrap = code_len_ref[chan][old_bank] - int'(state.code.chip);
    if (wrap <= 1) first = state.code.period + 2;
    else if (wrap == 2) first = state.code.period + ((state.code_frac >= words.code_fw) ? 2 : 1);
    else first = state.code.period + 1;
    multiple = lcm_ref(u_loop.len_old[chan], u_loop.len_new[chan]);
    target = first;
    offset = target - u_loop.bit_start[chan];
    while ((longint'(offset) % multiple) != 0) begin
      target = target + 1;
      offset = target - u_loop.bit_start[chan];
    end
    if (sec_len_ref[chan][old_bank] == sec_len_ref[chan][new_bank]) begin
      sec = SecIdxW'((longint'(state.code.sec) + longint'(PeriodW'(target - state.code.period))) %
                     sec_len_ref[chan][new_bank]);
    end else begin
      sec = SecIdxW'(longint'(target) % sec_len_ref[chan][new_bank]);
    end
  endtask

  function automatic int expected_engine(input int chan);
    if (ref_state[chan] == REF_ARMED && ref_switched[chan]) return ref_new_engine[chan];
    return chan_engine[chan];
  endfunction

  // Switch fields of a descriptor against the reference
  task automatic check_switch(input int engine, input burst_desc_t desc,
                              input longint unsigned block);
    int chan;
    bank_switch_t sw;
    bit kept_burst;
    chan = int'(desc.chan);
    // A burst issued before a halt that keeps the commit reaches the engine
    // with the switch it was issued with
    kept_burst = (ref_state[chan] == REF_KEPT);
    if (kept_burst) ref_state[chan] = ref_kept_pending[chan] ? REF_PENDING : REF_ARMED;
    if (desc.bank != ref_active[chan]) begin
      $error("channel %0d block %0d carries bank %0d, active is %0d", chan, block, desc.bank,
             ref_active[chan]);
      errors++;
    end
    if (ref_state[chan] == REF_PENDING && block >= ref_beff[chan]) begin
      if (block != ref_beff[chan]) begin
        $error("channel %0d ran block %0d past its commit hold at %0d", chan, block,
               ref_beff[chan]);
        errors++;
      end
      ref_target(chan, desc.st, desc.words, ref_pt[chan], ref_sec[chan]);
      ref_state[chan] = REF_ARMED;
      arms_seen++;
    end
    if (ref_state[chan] == REF_ARMED) begin
      sw = '{valid: 1'b1, bank: !ref_active[chan], period: ref_pt[chan], sec: ref_sec[chan]};
      if (desc.sw !== sw) begin
        $error("channel %0d block %0d switch %h, expected %h", chan, block, desc.sw, sw);
        errors++;
      end
      if (desc.sw_spacing != ref_new_spacing[chan] || desc.sw_boc != ref_new_boc[chan]) begin
        $error("channel %0d block %0d new spacing or BOC wrong", chan, block);
        errors++;
      end
      if (ref_rate[chan] != RATE_SAME && !ref_switched[chan]) begin
        if (desc.sw_rate != ref_rate[chan] ||
            desc.sw_code_fw != conv_ref(ref_rate[chan], desc.words.code_fw)) begin
          $error("channel %0d block %0d rate %0d word %h, expected %0d %h", chan, block,
                 desc.sw_rate, desc.sw_code_fw, ref_rate[chan],
                 conv_ref(ref_rate[chan], desc.words.code_fw));
          errors++;
        end
      end else if (desc.sw_rate != RATE_SAME || desc.sw_code_fw != desc.words.code_fw) begin
        $error("channel %0d block %0d rate %0d word %h after the switch", chan, block,
               desc.sw_rate, desc.sw_code_fw);
        errors++;
      end
    end else if (desc.sw !== '0 || desc.sw_rate != RATE_SAME || desc.sw_code_fw != '0 ||
                 desc.sw_spacing != '0 || desc.sw_boc) begin
      $error("channel %0d block %0d carries switch fields outside a commit", chan, block);
      errors++;
    end
    if (last_req[engine].sw !== desc.sw || last_req[engine].sw_rate != desc.sw_rate ||
        last_req[engine].sw_code_fw != desc.sw_code_fw ||
        last_req[engine].code_frac != desc.st.code_frac ||
        last_req[engine].code_fw != desc.words.code_fw) begin
      $error("channel %0d block %0d window request switch fields wrong", chan, block);
      errors++;
    end
    if (kept_burst) begin
      $display("channel %0d block %0d reached the engine after the halt, switch %0d", chan, block,
               desc.sw.valid);
      ref_state[chan] = REF_KEPT;
      ref_kept_pending[chan] = 1'b0;
    end
  endtask

  // Completion of a commit: the new bank becomes active, and a guard window
  // opens unless the channel has halted, which then ends that window at once
  task automatic ref_complete(input int chan, input bit halted);
    ref_active[chan] = !ref_active[chan];
    chan_engine[chan] = ref_new_engine[chan];
    ref_switched[chan] = 1'b0;
    ref_done_cycle[chan] = cycle;
    commits_done++;
    if (ref_guarded[chan] && !halted) begin
      ref_state[chan] = REF_GUARD;
      ref_count[chan] = 0;
      u_loop.guard_on[chan] = 1'b1;
      u_loop.guard_bank[chan] = ref_active[chan];
      u_loop.guard_count[chan] = 0;
    end else begin
      ref_state[chan] = REF_NONE;
      ref_outcome[chan] = ref_guarded[chan] ? 4 : 1;
    end
  endtask

  // Bursts issued with the switch, which the halt rule counts from their
  // issue, then halts. A halt in the cycle of an issue comes after it.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (dut.issue[engine]) begin
          int chan;
          chan = int'(dut.pick_chan[engine]);
          ref_out_sw[chan] = (ref_state[chan] == REF_ARMED) ||
              (ref_state[chan] == REF_PENDING && next_block[chan] >= ref_beff[chan] &&
               !wb_pending[chan]);
        end
      end

      // A halt of an armed commit once the burst with the switch dump has
      // issued no longer aborts it. With a burst with the switch still out,
      // the write-back of that burst decides.
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (sched_rcfg.halt[chan]) begin
          case (ref_state[chan])
            REF_PENDING, REF_ARMED: begin
              if (ref_state[chan] == REF_ARMED && ref_switched[chan] && !ref_out_sw[chan]) begin
                halts_kept++;
                ref_complete(chan, 1'b1);
              end else if (ref_out_sw[chan]) begin
                halts_kept++;
                ref_kept_pending[chan] = (ref_state[chan] == REF_PENDING);
                ref_state[chan] = REF_KEPT;
              end else begin
                ref_state[chan] = REF_NONE;
                ref_outcome[chan] = 4;
              end
            end
            REF_GUARD: begin
              ref_state[chan] = REF_NONE;
              ref_outcome[chan] = 4;
              u_loop.guard_on[chan] = 1'b0;
            end
            REF_ROLLBACK: ref_rb_halted[chan] = 1'b1;
            default: ;
          endcase
        end
      end
    end
  end

  // Completion at the write-back whose next base reaches the target period
  task automatic ref_write_back(input burst_wb_t wb);
    int chan;
    chan = int'(wb.chan);
    ref_out_sw[chan] = 1'b0;
    if (ref_state[chan] == REF_KEPT) begin
      if (period_reached(wb.st.code.period, ref_pt[chan]) || wb.sw_dump || ref_switched[chan]) begin
        ref_switch_wb[chan] = ref_switch_wb[chan] || wb.sw_dump;
        ref_complete(chan, 1'b1);
      end else begin
        ref_state[chan] = REF_NONE;
        ref_outcome[chan] = 4;
      end
      return;
    end
    if (ref_state[chan] != REF_ARMED) return;
    ref_switch_wb[chan] = ref_switch_wb[chan] || wb.sw_dump;
    if (period_reached(wb.st.code.period, ref_pt[chan])) begin
      ref_active[chan] = !ref_active[chan];
      chan_engine[chan] = ref_new_engine[chan];
      ref_switched[chan] = 1'b0;
      ref_done_cycle[chan] = cycle;
      commits_done++;
      if (ref_guarded[chan]) begin
        ref_state[chan] = REF_GUARD;
        ref_count[chan] = 0;
        u_loop.guard_on[chan] = 1'b1;
        u_loop.guard_bank[chan] = ref_active[chan];
        u_loop.guard_count[chan] = 0;
      end else begin
        ref_state[chan] = REF_NONE;
        ref_outcome[chan] = 1;
      end
    end else if (wb.sw_dump) begin
      ref_switched[chan] = 1'b1;
      switch_migrations++;
    end
  endtask

  // Guard pulses: the channel's last issued block holds the deciding dump
  always @(posedge clk) begin
    if (rst_n && guard.valid && ref_state[guard.chan] == REF_GUARD) begin
      int chan;
      chan = int'(guard.chan);
      if (!guard.locked) begin
        ref_state[chan] = REF_ROLLBACK;
        ref_rb_block[chan] = next_block[chan];
        ref_decide[chan] = guard.period;
        u_loop.guard_on[chan] = 1'b0;
      end else begin
        ref_count[chan]++;
        if (ref_count[chan] == ref_guard_len[chan]) begin
          ref_decide[chan] = guard.period;
          ref_state[chan] = REF_NONE;
          ref_outcome[chan] = 2;
          u_loop.guard_on[chan] = 1'b0;
        end
      end
    end
  end

  // Code generator query
  int query_wait = 0;
  always @(posedge clk) begin
    query.ack <= 1'b0;
    if (rst_n && query.req && !query.ack) begin
      if (query_wait == 0) begin
        query_wait = 1 + $urandom_range(3);
      end else if (query_wait == 1) begin
        query.ack <= 1'b1;
        query.code_len <= ChipW'(code_len_ref[query.chan][query.bank]);
        query.sec_len <= SecIdxW'(sec_len_ref[query.chan][query.bank]);
        query_wait = 0;
      end else begin
        query_wait--;
      end
    end
  end

  // Sequencer: take requests, then serve them one at a time
  always @(posedge clk) begin
    rcfg_seq.ack <= 1'b0;
    if (!rst_n) begin
      seq_kind_q.delete();
      seq_chan_q.delete();
      seq_slot_q.delete();
      seq_ring_q.delete();
      seq_block_q.delete();
      seq_bank_q.delete();
    end else begin
      if (rcfg_seq.req && !rcfg_seq.ack && !seq_ack_off && $urandom_range(2) == 0) begin
        rcfg_seq.ack <= 1'b1;
        seq_kind_q.push_back(rcfg_seq.kind);
        seq_chan_q.push_back(int'(rcfg_seq.chan));
        seq_slot_q.push_back(int'(rcfg_seq.slot));
        seq_ring_q.push_back(rcfg_seq.to_ring);
        seq_block_q.push_back(longint'(rcfg_seq.block));
        seq_bank_q.push_back(rcfg_seq.bank);
      end
      if (rcfg_seq.cancel) begin
        for (int index = seq_kind_q.size() - 1; index >= 0; index--) begin
          if (seq_kind_q[index] == RSEQ_GUARD_SNAP && seq_chan_q[index] == rcfg_seq.cancel_chan)
          begin
            seq_kind_q.delete(index);
            seq_chan_q.delete(index);
            seq_slot_q.delete(index);
            seq_ring_q.delete(index);
            seq_block_q.delete(index);
            seq_bank_q.delete(index);
          end
        end
      end
    end
  end

  task automatic seq_done(input rseq_kind_e kind, input int chan, input bit failed = 1'b0);
    rcfg_seq.done      <= 1'b1;
    rcfg_seq.done_kind <= kind;
    rcfg_seq.done_chan <= ChanW'(chan);
    rcfg_seq.done_err  <= failed;
    @(posedge clk);
    rcfg_seq.done <= 1'b0;
  endtask

  initial begin
    rcfg_seq.done = 1'b0;
    rcfg_seq.done_kind = RSEQ_GUARD_SNAP;
    rcfg_seq.done_chan = '0;
    rcfg_seq.done_err = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && seq_kind_q.size() > 0 && !seq_pause) begin
        rseq_kind_e kind;
        int chan;
        int slot;
        bit ring;
        longint unsigned block;
        bit old_bank;
        eng_state_t state;
        loop_words_t words;
        kind = seq_kind_q.pop_front();
        chan = seq_chan_q.pop_front();
        slot = seq_slot_q.pop_front();
        ring = seq_ring_q.pop_front();
        block = seq_block_q.pop_front();
        old_bank = seq_bank_q.pop_front();
        repeat ($urandom_range(10)) @(posedge clk);
        case (kind)
          RSEQ_GUARD_SNAP: begin
            guard_snaps++;
            if (block != ref_beff[chan] || slot != ref_slot[chan] || old_bank != ref_active[chan])
            begin
              $error("guard snapshot of channel %0d: block %0d slot %0d bank %0d", chan, block,
                     slot, old_bank);
              errors++;
            end
            ctx_read(chan, state, words);
            if (next_block[chan] != block || state !== exp_state[chan]) begin
              $error("guard snapshot of channel %0d read at block %0d, B_eff %0d", chan,
                     next_block[chan], block);
              errors++;
            end
            // A failed guard snapshot aborts the commit before it is armed
            if (chan == snap_fail_chan) begin
              ref_state[chan]   = REF_NONE;
              ref_outcome[chan] = 4;
            end
            seq_done(kind, chan, chan == snap_fail_chan);
          end
          RSEQ_ROLLBACK: begin
            rollbacks_served++;
            rb_in_service = 1'b1;
            repeat (rb_service_delay) @(posedge clk);
            if (block != ref_rb_block[chan] || old_bank == ref_active[chan] ||
                slot != ref_slot[chan]) begin
              $error("rollback of channel %0d: block %0d (expected %0d) bank %0d slot %0d", chan,
                     block, ref_rb_block[chan], old_bank, slot);
              errors++;
            end
            state = random_state(chan);
            state.next_epoch = exp_state[chan].next_epoch;
            words = random_words();
            ctx_write(chan, 1'b0, state, words);
            if (next_block[chan] != block) begin
              $error("rollback of channel %0d written at block %0d, expected %0d", chan,
                     next_block[chan], block);
              errors++;
            end
            exp_state[chan] = state;
            exp_words[chan] = words;
            ref_active[chan] = !ref_active[chan];
            chan_engine[chan] = ref_old_engine[chan];
            ref_state[chan] = REF_NONE;
            ref_outcome[chan] = ref_rb_halted[chan] ? 4 : 3;
            ref_rb_halted[chan] = 1'b0;
            seq_done(kind, chan);
            rb_in_service = 1'b0;
          end
          default: begin
            repeat (soft_delay) @(posedge clk);
            soft_served++;
            seq_done(kind, chan);
          end
        endcase
      end
    end
  end

  // Commit of channel chan: the shadow gets the new configuration, then CMD
  task automatic commit(input int chan, input bit guarded, input int new_engine,
                        input sig_mode_e new_mode, input logic [SpacingW-1:0] new_spacing,
                        input bit expect_ok = 1'b1);
    logic [RegW-1:0] data;
    logic err;
    longint unsigned blocks_before;
    int band;
    band = chan_band[chan];
    reg_write(chan_addr(chan, 8'h10), RegW'(band | (new_engine << 1) | (int'(new_mode) << 2)));
    reg_write(chan_addr(chan, 8'h14), RegW'(new_spacing));
    ref_new_engine[chan] = new_engine;
    ref_old_engine[chan] = chan_engine[chan];
    ref_new_spacing[chan] = new_spacing;
    ref_new_boc[chan] = (new_mode == SIG_BOC11);
    ref_rate[chan] = RATE_SAME;
    if ((new_mode == SIG_BPSK10) != (chan_mode[chan] == SIG_BPSK10)) begin
      ref_rate[chan] = (new_mode == SIG_BPSK10) ? RATE_UP : RATE_DOWN;
    end
    ref_switched[chan] = 1'b0;
    ref_switch_wb[chan] = 1'b0;
    ref_out_sw[chan] = 1'b0;
    ref_guarded[chan] = guarded;
    blocks_before = u_ring.blocks_done;
    reg_access(1'b1, chan_addr(chan, 8'h00), guarded ? 32'h4 : 32'h2, 4'hf, data, err);
    if (err == expect_ok) begin
      $error("commit of channel %0d: err %0d", chan, err);
      errors++;
    end
    if (err) return;
    reg_read(chan_addr(chan, 8'h08), data);
    if (data < RegW'(blocks_before + 1) || data > RegW'(u_ring.blocks_done + 1)) begin
      $error("commit of channel %0d stamped %0d, blocks done %0d to %0d", chan, data,
             blocks_before, u_ring.blocks_done);
      errors++;
    end
    ref_beff[chan] = data;
    if (next_block[chan] >= ref_beff[chan]) begin
      $error("channel %0d already issued block %0d at its commit stamp %0d", chan,
             next_block[chan], data);
      errors++;
    end
    chan_mode[chan] = new_mode;
    ref_state[chan] = REF_PENDING;
  endtask

  task automatic wait_commit(input int chan, input int limit = 400000);
    int waited = 0;
    while (ref_state[chan] != REF_NONE && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (ref_state[chan] != REF_NONE) begin
      $error("channel %0d commit still in state %0d", chan, ref_state[chan]);
      errors++;
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic set_lengths(input int chan, input int start, input int len_old,
                             input int len_new);
    u_loop.bit_start[chan] = PeriodW'(start);
    u_loop.len_old[chan] = IntegLenW'(len_old);
    u_loop.len_new[chan] = IntegLenW'(len_new);
  endtask

  // Outcome registers of a finished commit
  task automatic check_outcome(input int chan, input int outcome, input bit guarded,
                               input int count, input int cause = 0,
                               input bit completed = 1'b0);
    logic [RegW-1:0] status;
    logic [RegW-1:0] expected;
    reg_read(chan_addr(chan, 8'h04), status);
    if (status[5] || status[6] || status[3] != ref_active[chan]) begin
      $error("channel %0d STATUS %h after the commit, bank expected %0d", chan, status,
             ref_active[chan]);
      errors++;
    end
    case (outcome)
      1: expected = 32'h0800;
      2: expected = 32'h4800;
      3: expected = 32'h2800;
      default: expected = completed ? 32'h1800 : 32'h1000;
    endcase
    if ((status & 32'h7800) != expected) begin
      $error("channel %0d STATUS causes %h, expected %h", chan, status & 32'h7800, expected);
      errors++;
    end
    expected = RegW'(outcome | (cause << 4) | (guarded << 8) | (count << 16));
    reg_expect(chan_addr(chan, 8'hf0), expected);
    reg_write(chan_addr(chan, 8'h04), 32'h7800);
  endtask

  function automatic logic [RegW-1:0] cfg_word(input int chan, input int engine,
                                               input sig_mode_e mode);
    return RegW'(chan_band[chan] | (engine << 1) | (int'(mode) << 2));
  endfunction

  task automatic check_commits_ended();
    if (u_rcfg.u_checker.accepted != u_rcfg.u_checker.ended) begin
      int open_commits;
      open_commits = 0;
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (ref_state[chan] != REF_NONE) open_commits++;
      end
      if (open_commits == 0) begin
        $error("%0d commits accepted, %0d ended", u_rcfg.u_checker.accepted,
               u_rcfg.u_checker.ended);
        errors++;
      end
    end
    $display("commits: %0d accepted, %0d ended, %0d armed, %0d completed, %0d moved early",
             u_rcfg.u_checker.accepted, u_rcfg.u_checker.ended, arms_seen, commits_done,
             switch_migrations);
  endtask

  // Plain commits: arming for several integration length pairs, engine moves,
  // chip-rate changes both ways, completion, flip and copy-forward
  task automatic test_commit();
    int lengths[6] = '{1, 2, 4, 5, 10, 20};
    u_ring.word_period = 50;
    epoch_period = 20000;
    epochs_on = 1'b1;
    wait_blocks(2);
    for (int chan = 0; chan < 8; chan++) start_channel(chan, chan % 2, (chan / 2) % 2);
    wait_blocks(4);
    for (int round = 0; round < 4; round++) begin
      for (int chan = 0; chan < 8; chan++) begin
        int new_engine;
        sig_mode_e mode;
        new_engine = $urandom_range(1);
        mode = sig_mode_e'($urandom_range(2));
        code_len_ref[chan][!ref_active[chan]] = 1023 + $urandom_range(9207);
        sec_len_ref[chan][!ref_active[chan]] = ($urandom_range(1) != 0) ?
            sec_len_ref[chan][ref_active[chan]] : 1 + $urandom_range(99);
        set_lengths(chan, $urandom, lengths[$urandom_range(5)], lengths[$urandom_range(5)]);
        // Period starts one and two chips ahead of the base at B_eff
        if (round == 0 && chan < 2) begin
          code_len_ref[chan][ref_active[chan]] = int'(exp_state[chan].code.chip) + 1 + chan;
        end
        commit(chan, 1'b0, new_engine, mode, SpacingW'(3277 + $urandom_range(29491)));
      end
      for (int chan = 0; chan < 8; chan++) begin
        wait_commit(chan);
        check_outcome(chan, 1, 1'b0, 0);
        reg_expect(chan_addr(chan, 8'h10), cfg_word(chan, ref_new_engine[chan], chan_mode[chan]),
                   32'hf);
        reg_expect(chan_addr(chan, 8'hec), RegW'(ref_pt[chan]));
        // Shadow writes wait for the copy-forward's tail
        if (cycle - ref_done_cycle[chan] < 30) begin
          reg_write(chan_addr(chan, 8'h14), 32'd8192, 1'b1);
        end
      end
      repeat (300) @(posedge clk);
      for (int chan = 0; chan < 8; chan++) begin
        reg_write(chan_addr(chan, 8'h14), 32'd8192);
        code_len_ref[chan][!ref_active[chan]] = code_len_ref[chan][ref_active[chan]];
        sec_len_ref[chan][!ref_active[chan]] = sec_len_ref[chan][ref_active[chan]];
      end
    end
    drain();
    check_quiet_lags();
    if (switch_migrations == 0) begin
      $error("no commit moved its channel at a switch dump before completing");
      errors++;
    end
  endtask

  // Commits whose integration lengths come from outside the legal set, paired
  // with legal ones and with each other
  task automatic test_commit_len();
    int odd[5] = '{3, 6, 7, 9, 15};
    int legal[6] = '{1, 2, 4, 5, 10, 20};
    u_ring.word_period = 50;
    wait_blocks(2);
    for (int chan = 0; chan < 8; chan++) start_channel(chan, chan % 2, (chan / 2) % 2);
    wait_blocks(4);
    for (int round = 0; round < 3; round++) begin
      for (int chan = 0; chan < 8; chan++) begin
        int len_old;
        int len_new;
        len_old = odd[$urandom_range(4)];
        len_new = legal[1+$urandom_range(4)];
        if (chan % 3 == 1) begin
          len_old = legal[1+$urandom_range(4)];
          len_new = odd[$urandom_range(4)];
        end else if (chan % 3 == 2) begin
          len_new = odd[$urandom_range(4)];
        end
        set_lengths(chan, $urandom, len_old, len_new);
        commit(chan, 1'b0, chan_engine[chan], chan_mode[chan],
               SpacingW'(3277 + $urandom_range(29491)));
      end
      for (int chan = 0; chan < 8; chan++) begin
        wait_commit(chan);
        check_outcome(chan, 1, 1'b0, 0);
        reg_expect(chan_addr(chan, 8'hec), RegW'(ref_pt[chan]));
      end
      repeat (300) @(posedge clk);
    end
    drain();
    check_quiet_lags();
  endtask

  // Every acceptance condition of a commit
  task automatic test_commit_refuse();
    bit err;
    longint unsigned block;
    longint unsigned expected;
    eng_state_t state;
    loop_words_t words;
    u_ring.word_period = 60;
    wait_blocks(2);
    start_channel(0, 0, 0);
    start_channel(1, 1, 1);
    wait_blocks(4);

    // Command bits
    reg_write(chan_addr(0, 8'h00), 32'h3, 1'b1);
    reg_write(chan_addr(0, 8'h00), 32'h6, 1'b1);
    reg_write(chan_addr(0, 8'h00), 32'h7, 1'b1);
    reg_write(chan_addr(5, 8'h00), 32'h2, 1'b1);
    reg_write(chan_addr(5, 8'h00), 32'h4, 1'b1);
    reg_expect(chan_addr(0, 8'h04), 32'h2 | (ref_active[0] << 3), 32'h7f);

    // A change of band
    reg_write(chan_addr(0, 8'h10), 32'h1);
    reg_write(chan_addr(0, 8'h00), 32'h2, 1'b1);
    reg_write(chan_addr(0, 8'h10), 32'h0);

    // A stamped block held for a snapshot
    stamp(STAMP_SNAPSHOT, 0, err, block, expected);
    reg_write(chan_addr(0, 8'h00), 32'h2, 1'b1);
    ctx_read(0, state, words);
    release_chan(0);

    // A commit pending: second commit, banked writes and restores refused
    chan_mode[0] = SIG_BPSK1;
    chan_mode[1] = SIG_BPSK1;
    commit(0, 1'b0, 1, SIG_BPSK1, 16'd4000);
    reg_expect(chan_addr(0, 8'h04), 32'h22 | (ref_active[0] << 3), 32'h7f);
    reg_expect(chan_addr(0, 8'he8), 32'h1, 32'h1);
    reg_write(chan_addr(0, 8'h00), 32'h2, 1'b1);
    reg_write(chan_addr(0, 8'h00), 32'h4, 1'b1);
    reg_write(chan_addr(0, 8'h14), 32'd5000, 1'b1);
    reg_write(chan_addr(0, 8'h10), 32'h0, 1'b1);
    stamp(STAMP_RESTORE, 0, err, block, expected);
    if (!err) begin
      $error("restore stamped while a commit is pending");
      errors++;
    end
    wait_commit(0);
    check_outcome(0, 1, 1'b0, 0);

    // The copy-forward's tail, then a second commit
    reg_write(chan_addr(0, 8'h00), 32'h2, 1'b1);
    repeat (300) @(posedge clk);
    commit(0, 1'b0, 0, SIG_BPSK1, 16'd5000);
    wait_commit(0);
    check_outcome(0, 1, 1'b0, 0);
    drain();
    check_quiet_lags();
  endtask

  // Halts with a commit pending, armed or guarded
  task automatic test_commit_halt();
    u_ring.word_period = 60;
    wait_blocks(2);
    for (int chan = 0; chan < 4; chan++) start_channel(chan, 0, chan % 2);
    wait_blocks(4);

    // Pending and not armed: the engine is stalled, so B_eff lies ahead
    @(negedge clk) u_engine0.stall = 1'b1;
    wait_blocks(3);
    commit(0, 1'b0, 1, SIG_BPSK10, 16'd5000);
    reg_write(chan_addr(0, 8'h00), 32'h1);
    ref_state[0] = REF_NONE;
    @(negedge clk) u_engine0.stall = 1'b0;
    repeat (20) @(posedge clk);
    check_outcome(0, 4, 1'b0, 0, 1);
    reg_expect(chan_addr(0, 8'h10), cfg_word(0, 1, SIG_BPSK10), 32'hf);
    reg_write(chan_addr(0, 8'h14), 32'd6000);

    // Guard window open: the new bank stays and the shadow follows it
    set_lengths(1, 0, 1, 1);
    reg_write(chan_addr(1, 8'he0), 32'd200);
    ref_guard_len[1] = 200;
    ref_slot[1] = 0;
    commit(1, 1'b1, 0, SIG_BOC11, 16'd7000);
    while (ref_state[1] != REF_GUARD) @(posedge clk);
    wait_blocks(2);
    reg_write(chan_addr(1, 8'h00), 32'h2, 1'b1);
    reg_write(chan_addr(1, 8'h14), 32'd9000, 1'b1);
    reg_expect(chan_addr(1, 8'h04), 32'h42, 32'h67);
    reg_write(chan_addr(1, 8'h00), 32'h1);
    u_loop.guard_on[1] = 1'b0;
    ref_state[1] = REF_NONE;
    repeat (20) @(posedge clk);
    check_outcome(1, 4, 1'b1, int'(u_rcfg.slot_count_q[0]), 1, 1'b1);
    reg_expect(chan_addr(1, 8'h10), cfg_word(1, 0, SIG_BOC11), 32'hf);

    // Time lost with a commit pending
    commit(2, 1'b0, 0, SIG_BPSK1, 16'd9000);
    u_ring.time_lost_pulse(2'b00);
    for (int chan = 0; chan < 4; chan++) ref_state[chan] = REF_NONE;
    repeat (NumChannels + 300) @(posedge clk);
    check_outcome(2, 4, 1'b0, 0, 3);
    if (u_rcfg.lock_q != '0 || u_rcfg.slot_busy_q != '0) begin
      $error("locks or guard slots left after the halts");
      errors++;
    end
  endtask

  // Guarded commits: eight slots, a ninth refused, passes and rollbacks
  task automatic test_guard();
    logic [RegW-1:0] data;
    u_ring.word_period = 50;
    wait_blocks(2);
    for (int chan = 0; chan < 9; chan++) start_channel(chan, chan % 2, chan % 2);
    wait_blocks(4);
    for (int chan = 0; chan < 9; chan++) begin
      chan_mode[chan] = SIG_BPSK1;
      set_lengths(chan, $urandom_range(7), 1, 1);
      ref_guard_len[chan] = 2 + chan % 3;
      ref_slot[chan] = chan;
      reg_write(chan_addr(chan, 8'he0), RegW'(ref_guard_len[chan]));
      // Even channels pass, odd ones lose lock at their second integration
      u_loop.guard_fail_at[chan] = (chan % 2 != 0) ? 2 : 0;
    end
    for (int chan = 0; chan < 8; chan++) begin
      commit(chan, 1'b1, !chan_engine[chan], SIG_BPSK1, 16'd6000 + 16'(chan));
      reg_expect(chan_addr(chan, 8'he8), 32'h0000_0809 | (chan << 8), 32'h0000_0f09);
    end
    commit(8, 1'b1, 0, SIG_BPSK1, 16'd6000, 1'b0);
    reg_expect(chan_addr(8, 8'h04), 32'h2 | (ref_active[8] << 3), 32'h7f);
    for (int chan = 0; chan < 8; chan++) begin
      wait_commit(chan, 800000);
      while (u_rcfg.guard_q[chan]) @(posedge clk);
      repeat (4) @(posedge clk);
      if (chan % 2 == 0) begin
        check_outcome(chan, 2, 1'b1, ref_guard_len[chan]);
      end else begin
        check_outcome(chan, 3, 1'b1, 2);
        reg_expect(chan_addr(chan, 8'hf8), RegW'(ref_rb_block[chan]));
        reg_expect(chan_addr(chan, 8'hfc), RegW'(ref_rb_block[chan] >> 32));
      end
      reg_expect(chan_addr(chan, 8'hf4), RegW'(ref_decide[chan]));
    end
    if (guard_snaps != 8 || rollbacks_served != 4) begin
      $error("%0d guard snapshots and %0d rollbacks served", guard_snaps, rollbacks_served);
      errors++;
    end
    // Slots are free again
    repeat (300) @(posedge clk);
    u_loop.guard_fail_at[8] = 0;
    ref_slot[8] = 0;
    commit(8, 1'b1, 1, SIG_BPSK1, 16'd6100);
    wait_commit(8, 800000);
    while (u_rcfg.guard_q[8]) @(posedge clk);
    repeat (4) @(posedge clk);
    check_outcome(8, 2, 1'b1, ref_guard_len[8]);
    drain();
    check_quiet_lags();
    reg_read(chan_addr(8, 8'he8), data);
    if (data != 0) begin
      $error("RCFG_STATE %h after the guard", data);
      errors++;
    end
  endtask

  // A guard snapshot that the sequencer reports as failed aborts its commit
  // with cause 5, frees the slot and unlocks the banks, and the old bank stays
  // active. The next guarded commit of the channel takes the same slot.
  task automatic test_guard_snap_fail();
    u_ring.word_period = 50;
    wait_blocks(2);
    for (int chan = 0; chan < 2; chan++) start_channel(chan, chan % 2, chan % 2);
    wait_blocks(4);
    for (int chan = 0; chan < 2; chan++) begin
      chan_mode[chan] = SIG_BPSK1;
      set_lengths(chan, 0, 1, 1);
      u_loop.guard_fail_at[chan] = 0;
    end

    // Channel 1 holds slot 0 with a long guard window, so channel 0 takes slot 1
    ref_guard_len[1] = 200;
    reg_write(chan_addr(1, 8'he0), 32'd200);
    ref_slot[1] = 0;
    commit(1, 1'b1, chan_engine[1], SIG_BPSK1, 16'd6200);
    ref_guard_len[0] = 3;
    reg_write(chan_addr(0, 8'he0), 32'd3);
    ref_slot[0] = 1;
    snap_fail_chan = 0;
    commit(0, 1'b1, !chan_engine[0], SIG_BPSK1, 16'd6000);
    while (ref_state[0] != REF_NONE) @(posedge clk);
    repeat (40) @(posedge clk);
    check_outcome(0, 4, 1'b1, 0, 5);
    reg_expect(chan_addr(0, 8'he8), 32'h0, 32'h0000_0809);
    reg_expect(chan_addr(0, 8'hec), 32'h0);
    reg_expect(chan_addr(0, 8'h14), 32'd6000);
    if (u_rcfg.slot_busy_q[1] || u_rcfg.lock_q[0]) begin
      $error("guard slot 1 or the banks of channel 0 left after the failed snapshot");
      errors++;
    end

    // The banks take writes again and the next guarded commit is accepted
    snap_fail_chan = -1;
    u_loop.guard_fail_at[0] = 0;
    reg_write(chan_addr(0, 8'h14), 32'd6100);
    commit(0, 1'b1, !chan_engine[0], SIG_BPSK1, 16'd6300);
    reg_expect(chan_addr(0, 8'he8), 32'h0000_0909, 32'h0000_0f09);
    wait_commit(0, 800000);
    while (u_rcfg.guard_q[0]) @(posedge clk);
    repeat (4) @(posedge clk);
    check_outcome(0, 2, 1'b1, ref_guard_len[0]);

    // Channel 1 still holds slot 0 and is stopped
    reg_expect(chan_addr(1, 8'he8), 32'h0000_0808, 32'h0000_0f09);
    reg_write(chan_addr(1, 8'h00), 32'h1);
    u_loop.guard_on[1] = 1'b0;
    ref_state[1] = REF_NONE;
    repeat (20) @(posedge clk);
    check_outcome(1, 4, 1'b1, int'(u_rcfg.slot_count_q[0]), 1, 1'b1);
    if (guard_snaps != 3) begin
      $error("%0d guard snapshots served, expected 3", guard_snaps);
      errors++;
    end
    drain();
    check_quiet_lags();
  endtask

  // Band lost alone, which the ring writer never makes, halts the channels of
  // that band. Each is checked halted and out of the epochs with only the
  // band-lost cause, and the commit-aborted cause where a commit was open.
  task automatic check_band_halt(input int chan, input bit aborted);
    reg_expect(chan_addr(chan, 8'h04), 32'h0403 | (RegW'(aborted) << 12), 32'h1707);
    if (!halted_seen[chan] || epoch.member[chan] || !irq_seen[chan]) begin
      $error("channel %0d after band lost: halt %0d member %0d irq %0d", chan, halted_seen[chan],
             epoch.member[chan], irq_seen[chan]);
      errors++;
    end
    reg_write(chan_addr(chan, 8'h04), 32'h0000_0400);
  endtask

  task automatic check_still_tracking(input int chan);
    reg_expect(chan_addr(chan, 8'h04), 32'h0002, 32'h0707);
    if (halted_seen[chan] || !epoch.member[chan]) begin
      $error("channel %0d on the other band halted by band lost", chan);
      errors++;
    end
  endtask

  // The reference drops the commit at the halt report, so bursts issued
  // before the halt are still checked against it
  task automatic band_lost_halt(input int chan, input logic [NumBands-1:0] bands);
    int waited = 0;
    $display("band lost %b at time %0t, channel %0d halting", bands, $time, chan);
    u_ring.band_lost_pulse(bands);
    while (!halted_seen[chan] && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    u_loop.guard_on[chan] = 1'b0;
  endtask

  task automatic wait_ref_state(input int chan, input ref_state_e state, input int limit);
    int waited = 0;
    while (ref_state[chan] != state && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (ref_state[chan] != state) begin
      $error("channel %0d commit in state %0d, waiting for %0d", chan, ref_state[chan], state);
      errors++;
    end
  endtask

  task automatic wait_guard_closed(input int chan);
    int waited = 0;
    while (sched_rcfg.guard_open[chan] && waited < 400000) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
  endtask

  // Banked writes are taken once the abort has unlocked the channel
  task automatic check_unlocked(input int chan, input logic [SpacingW-1:0] spacing);
    repeat (200) @(posedge clk);
    if (bank.lock[chan]) begin
      $error("banked registers of channel %0d still locked after the abort", chan);
      errors++;
    end
    reg_write(chan_addr(chan, 8'h14), RegW'(spacing));
    reg_expect(chan_addr(chan, 8'h14), RegW'(spacing));
  endtask

  // Band lost ends a pending commit, first held before B_eff and then armed,
  // with cause 4, while a commit on the other band lands. The old bank stays
  // and the shadow keeps what software wrote. A later commit on the channel
  // is accepted and lands at the reference's target period, and at the end
  // time lost with band lost on one band reports cause 3, the first cause.
  task automatic test_band_lost_commit();
    u_ring.word_period = 60;
    wait_blocks(2);
    start_channel(0, 0, 0);
    start_channel(1, 1, 1);
    start_channel(2, 0, 1);
    start_channel(3, 1, 0);
    wait_blocks(4);

    // Pending and held: engine 0 is stalled, so B_eff lies ahead
    @(negedge clk) u_engine0.stall = 1'b1;
    wait_blocks(3);
    commit(0, 1'b0, 1, SIG_BPSK10, 16'd5000);
    commit(1, 1'b0, 0, SIG_BOC11, 16'd7000);
    reg_expect(chan_addr(0, 8'he8), 32'h1, 32'h3);
    band_lost_halt(0, 2'b01);
    @(negedge clk) u_engine0.stall = 1'b0;
    repeat (20) @(posedge clk);
    check_band_halt(0, 1'b1);
    check_band_halt(2, 1'b0);
    check_still_tracking(1);
    check_still_tracking(3);
    reg_expect(chan_addr(2, 8'hf0), 32'h0);
    check_outcome(0, 4, 1'b0, 0, 4);
    reg_expect(chan_addr(0, 8'he8), 32'h0);
    reg_expect(chan_addr(0, 8'hec), 32'h0);
    reg_expect(chan_addr(0, 8'h10), cfg_word(0, 1, SIG_BPSK10), 32'hf);
    reg_expect(chan_addr(0, 8'h14), 32'd5000);
    wait_commit(1);
    check_outcome(1, 1, 1'b0, 0);
    check_unlocked(0, 16'd5100);

    // Armed: the bursts carry the switch. The bit start lies behind p0, so
    // p_t is 20 periods on from it.
    repeat (2000) @(posedge clk);
    start_channel(0, 0, 0);
    wait_blocks(2);
    set_lengths(0, int'(exp_state[0].code.period) - 8, 20, 20);
    commit(0, 1'b0, 1, SIG_BPSK1, 16'd4500);
    wait_ref_state(0, REF_ARMED, 100000);
    wait_blocks(2);
    if (ref_state[0] != REF_ARMED) begin
      $error("channel 0 commit left the armed state before band lost");
      errors++;
    end
    reg_expect(chan_addr(0, 8'he8), 32'h3, 32'h3);
    reg_expect(chan_addr(0, 8'hec), RegW'(ref_pt[0]));
    // Just after a descriptor of the channel is taken, so no burst of it is
    // in prefetch at the halt
    begin
      longint unsigned issued;
      issued = next_block[0];
      while (next_block[0] == issued) @(posedge clk);
    end
    band_lost_halt(0, 2'b01);
    // The burst already issued writes back and must not complete the commit
    repeat (400) @(posedge clk);
    check_band_halt(0, 1'b1);
    check_still_tracking(1);
    check_still_tracking(3);
    check_outcome(0, 4, 1'b0, 0, 4);
    reg_expect(chan_addr(0, 8'he8), 32'h0);
    reg_expect(chan_addr(0, 8'hec), RegW'(ref_pt[0]));
    reg_expect(chan_addr(0, 8'h10), cfg_word(0, 1, SIG_BPSK1), 32'hf);
    reg_expect(chan_addr(0, 8'h14), 32'd4500);
    check_unlocked(0, 16'd4600);

    // A later commit is accepted and lands
    repeat (2000) @(posedge clk);
    start_channel(0, 0, 0);
    wait_blocks(3);
    set_lengths(0, 0, 1, 1);
    commit(0, 1'b0, 1, SIG_BOC11, 16'd6500);
    wait_commit(0);
    check_outcome(0, 1, 1'b0, 0);
    reg_expect(chan_addr(0, 8'hec), RegW'(ref_pt[0]));
    repeat (300) @(posedge clk);
    reg_expect(chan_addr(0, 8'h10), cfg_word(0, 1, SIG_BOC11), 32'hf);
    reg_expect(chan_addr(0, 8'h14), 32'd6500);
    drain();
    check_quiet_lags();

    // Time lost comes first when band lost pulses with it. The ring is
    // stopped, so the commit stays held before its B_eff.
    commit(3, 1'b0, 1, SIG_BPSK1, 16'd5500);
    u_ring.time_lost_pulse(2'b10);
    for (int chan = 0; chan < 4; chan++) ref_state[chan] = REF_NONE;
    repeat (NumChannels + 300) @(posedge clk);
    reg_expect(chan_addr(3, 8'h04), 32'h1603, 32'h1707);
    check_outcome(3, 4, 1'b0, 0, 3);
    check_unlocked(3, 16'd5600);
  endtask

  // Band lost ends an open guard window with cause 4. The new bank stays, the
  // copy-forward runs, and slot 0 is freed while channel 1 on the other band
  // keeps slot 1. The next guarded commit of channel 0 takes slot 0 again and
  // passes. Time lost with band lost then ends channel 1's window with cause 3.
  task automatic test_band_lost_guard();
    u_ring.word_period = 50;
    wait_blocks(2);
    start_channel(0, 0, 0);
    start_channel(1, 1, 1);
    start_channel(2, 0, 1);
    wait_blocks(4);
    for (int chan = 0; chan < 2; chan++) begin
      chan_mode[chan] = SIG_BPSK1;
      set_lengths(chan, 0, 1, 1);
      u_loop.guard_fail_at[chan] = 0;
      ref_guard_len[chan] = 200;
      ref_slot[chan] = chan;
      reg_write(chan_addr(chan, 8'he0), 32'd200);
    end
    commit(0, 1'b1, 1, SIG_BPSK1, 16'd6000);
    commit(1, 1'b1, 0, SIG_BOC11, 16'd7000);
    reg_expect(chan_addr(1, 8'he8), 32'h0000_0909, 32'h0000_0f09);

    // Guard window open with integrations counted. The loop stand-in then
    // stops reporting lock, so the count cannot move in the halt cycle.
    wait_ref_state(0, REF_GUARD, 400000);
    while (ref_count[0] < 2 && ref_state[0] == REF_GUARD) @(posedge clk);
    u_loop.guard_on[0] = 1'b0;
    repeat (20) @(posedge clk);
    reg_expect(chan_addr(0, 8'he8), 32'h0000_0808 | (RegW'(ref_count[0]) << 16),
               32'h00ff_0f09);
    band_lost_halt(0, 2'b01);
    repeat (100) @(posedge clk);
    check_band_halt(0, 1'b1);
    check_band_halt(2, 1'b0);
    check_still_tracking(1);
    check_outcome(0, 4, 1'b1, ref_count[0], 4, 1'b1);
    reg_expect(chan_addr(0, 8'he8), 32'h0, 32'h0000_0f7f);
    reg_expect(chan_addr(0, 8'h10), cfg_word(0, 1, SIG_BPSK1), 32'hf);
    reg_expect(chan_addr(0, 8'h14), 32'd6000);
    reg_expect(chan_addr(1, 8'he8), 32'h0000_0908, 32'h0000_0f08);
    check_unlocked(0, 16'd6100);

    // Slot 0 is free again: the next guarded commit takes it and passes
    repeat (2000) @(posedge clk);
    start_channel(0, 0, 0);
    wait_blocks(3);
    ref_guard_len[0] = 2;
    reg_write(chan_addr(0, 8'he0), 32'd2);
    ref_slot[0] = 0;
    commit(0, 1'b1, 1, SIG_BPSK1, 16'd6300);
    reg_expect(chan_addr(0, 8'he8), 32'h0000_0809, 32'h0000_0f09);
    wait_commit(0, 800000);
    wait_guard_closed(0);
    check_outcome(0, 2, 1'b1, 2);
    reg_expect(chan_addr(0, 8'hec), RegW'(ref_pt[0]));

    // Channel 1's window ended by time lost with band lost on its band
    wait_ref_state(1, REF_GUARD, 400000);
    u_loop.guard_on[1] = 1'b0;
    repeat (20) @(posedge clk);
    u_ring.time_lost_pulse(2'b10);
    for (int chan = 0; chan < 3; chan++) ref_state[chan] = REF_NONE;
    repeat (NumChannels + 300) @(posedge clk);
    reg_expect(chan_addr(1, 8'h04), 32'h0603, 32'h0707);
    check_outcome(1, 4, 1'b1, ref_count[1], 3, 1'b1);
    check_unlocked(1, 16'd7100);
    if (guard_snaps != 3) begin
      $error("%0d guard snapshots served, expected 3", guard_snaps);
      errors++;
    end
  endtask

  // An armed commit whose channel halts by band lost while a burst of it
  // waits in the prefetch slot. Engine 0 refuses descriptors, so the burst
  // issued before the halt reaches the engine only after it. It completes
  // without completing the commit, which ends with cause 4 and the old bank.
  task automatic test_band_lost_prefetch();
    u_ring.word_period = 60;
    wait_blocks(2);
    start_channel(0, 0, 0);
    start_channel(1, 1, 1);
    wait_blocks(4);
    set_lengths(0, int'(exp_state[0].code.period) - 8, 20, 20);
    commit(0, 1'b0, 1, SIG_BPSK1, 16'd4500);
    wait_ref_state(0, REF_ARMED, 100000);
    begin
      longint unsigned issued;
      int waited;
      issued = next_block[0];
      while (next_block[0] == issued) @(posedge clk);
      @(negedge clk) u_engine0.stall = 1'b1;
      waited = 0;
      while (!(burst0.desc_valid && burst0.desc.chan == 0) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (!burst0.desc_valid) begin
        $error("no descriptor of channel 0 waited at engine 0");
        errors++;
      end
    end
    reg_expect(chan_addr(0, 8'he8), 32'h3, 32'h3);
    band_lost_halt(0, 2'b01);
    repeat (20) @(posedge clk);
    @(negedge clk) u_engine0.stall = 1'b0;
    repeat (400) @(posedge clk);
    check_band_halt(0, 1'b1);
    check_still_tracking(1);
    check_outcome(0, 4, 1'b0, 0, 4);
    reg_expect(chan_addr(0, 8'he8), 32'h0);
    check_unlocked(0, 16'd4600);
    ref_state[0] = REF_NONE;
    drain();
    check_quiet_lags();
  endtask

  // Plain commits whose software bit start lies a few periods ahead of p0, so
  // the count from the bit start wraps modulo 2^32 between p0 and the target.
  // With 20 and with 10 periods p_t is the bit start itself.
  task automatic test_commit_bit_start_ahead();
    u_ring.word_period = 60;
    wait_blocks(2);
    start_channel(0, 0, 0);
    start_channel(1, 1, 1);
    wait_blocks(4);
    set_lengths(0, int'(exp_state[0].code.period) + 12, 20, 20);
    set_lengths(1, int'(exp_state[1].code.period) + 5, 10, 10);
    commit(0, 1'b0, 0, SIG_BPSK1, 16'd4500);
    commit(1, 1'b0, 1, SIG_BPSK1, 16'd4600);
    for (int chan = 0; chan < 2; chan++) begin
      wait_commit(chan);
      check_outcome(chan, 1, 1'b0, 0);
      reg_expect(chan_addr(chan, 8'hec), RegW'(ref_pt[chan]));
      if (ref_pt[chan] != u_loop.bit_start[chan]) begin
        $error("channel %0d target %h is not the bit start %h", chan, ref_pt[chan],
               u_loop.bit_start[chan]);
        errors++;
      end
    end
    drain();
    check_quiet_lags();
  endtask

  // Registers of the reconfiguration part
  task automatic test_rcfg_regs();
    logic [RegW-1:0] data;
    logic err;
    for (int offset = 'he0; offset < 'h100; offset += 4) begin
      if (offset != 'he4) begin
        reg_expect(chan_addr(3, 8'(offset)), (offset == 'he0) ? 32'h4 : 32'h0);
      end
    end
    reg_read(chan_addr(3, 8'he4), data, 1'b1);
    reg_write(chan_addr(3, 8'he0), 32'h0, 1'b1);
    reg_expect(chan_addr(3, 8'he0), 32'h4);
    reg_write(chan_addr(3, 8'he0), 32'hffff_ffff);
    reg_expect(chan_addr(3, 8'he0), 32'h1ff);
    reg_access(1'b1, chan_addr(3, 8'he0), 32'h0000_0012, 4'b0001, data, err);
    reg_expect(chan_addr(3, 8'he0), 32'h112);
    reg_access(1'b1, chan_addr(3, 8'he0), 32'h0000_0000, 4'b0010, data, err);
    reg_expect(chan_addr(3, 8'he0), 32'h012);
    reg_expect(chan_addr(4, 8'he0), 32'h4);
    for (int offset = 'he8; offset < 'h100; offset += 4) begin
      reg_write(chan_addr(3, 8'(offset)), 32'h1, 1'b1);
    end
    reg_read(chan_addr(NumChannels, 8'he0), data, 1'b1);
    reg_read(chan_addr(3, 8'he2), data, 1'b1);

    // Software snapshot, queued and served
    soft_delay = 200;
    reg_write(chan_addr(3, 8'he4), 32'h0);
    reg_expect(chan_addr(3, 8'he8), 32'h0);
    reg_write(chan_addr(3, 8'he4), 32'h1);
    reg_expect(chan_addr(3, 8'he8), 32'h10);
    reg_write(chan_addr(3, 8'he4), 32'h1, 1'b1);
    reg_write(chan_addr(7, 8'he4), 32'h1);
    repeat (600) @(posedge clk);
    reg_expect(chan_addr(3, 8'he8), 32'h0);
    reg_expect(chan_addr(7, 8'he8), 32'h0);
    reg_write(chan_addr(3, 8'he4), 32'h1);
    repeat (300) @(posedge clk);
    reg_expect(chan_addr(3, 8'he8), 32'h0);
  endtask

  // Halts placed against the issue of the switching descriptor, the burst
  // whose block holds the switch dump. The channel runs alone on engine 0, and
  // every burst dumps, so each burst moves the window base on by one period
  // (or, with the late base, the switch dump's burst leaves it one behind).
  localparam int CauseStop = 1;
  localparam int CauseOverrun = 2;
  localparam int CauseTimeLost = 3;
  localparam int CauseBandLost = 4;

  int switch_issue_cycle;
  int switch_halt_cycle;
  logic [ChanW-1:0] stop_force_chan;
  bit watch_switch = 1'b0;
  int watch_chan = 0;
  logic [PeriodW-1:0] watch_target;

  // The picker takes the channel for engine 0 in the next cycle
  function automatic bit issue_next(input int chan);
    logic [ChanW-1:0] next;
    next = (dut.g_pick[0].u_pick.upper != '0) ? dut.g_pick[0].u_pick.upper_first :
        dut.g_pick[0].u_pick.any_first;
    return dut.g_pick[0].u_pick.take && (dut.g_pick[0].u_pick.ready != '0) &&
        (next == ChanW'(chan));
  endfunction

  function automatic bit issue_now(input int chan);
    return dut.issue[0] && (dut.pick_chan[0] == ChanW'(chan));
  endfunction

  // The next burst of the channel holds the switch dump
  function automatic bit next_switches(input int chan, input logic [PeriodW-1:0] target);
    return !wb_pending[chan] && (exp_state[chan].code.period + 1'b1 == target) &&
        !exp_state[chan].acc[1][0];
  endfunction

  always @(posedge clk) begin
    if (rst_n && watch_switch) begin
      if (issue_now(watch_chan) && next_switches(watch_chan, watch_target) &&
          switch_issue_cycle < 0) begin
        switch_issue_cycle = int'(cycle);
      end
      if (sched_rcfg.halt[watch_chan] && switch_halt_cycle < 0) begin
        switch_halt_cycle = int'(cycle);
      end
    end
  end

  // Drive a halt cause for the current cycle, from a negative edge. The stop
  // is forced onto the control logic's input, because the register path
  // cannot place it on a given cycle.
  task automatic drive_halt(input int cause, input int chan);
    case (cause)
      CauseStop: begin
        stop_force_chan = ChanW'(chan);
        force dut.stop_valid = 1'b1;
        force dut.stop_chan = stop_force_chan;
      end
      CauseTimeLost: status.time_lost = 1'b1;
      CauseBandLost: status.band_lost = 2'b01;
      default: begin
        $error("cause %0d cannot be driven on a cycle", cause);
        errors++;
      end
    endcase
    @(negedge clk);
    release dut.stop_valid;
    release dut.stop_chan;
    status.time_lost = 1'b0;
    status.band_lost = 2'b00;
  endtask

  // Outcome of a halted commit: complete (new bank, shadow copied forward,
  // RESULT 1, or for a guarded commit its window ended with the cause) or
  // aborted (old bank, shadow as written), with the slot and the lock freed
  task automatic check_halt_outcome(input int chan, input bit guarded, input int cause,
                                    input bit complete, input bit old_bank,
                                    input logic [SpacingW-1:0] old_spacing,
                                    input logic [SpacingW-1:0] new_spacing,
                                    input logic [PeriodW-1:0] target);
    lfg_chan_sched_pkg::chan_cfg_t active_cfg;
    if (ref_state[chan] != REF_NONE) begin
      $error("channel %0d reference commit still in state %0d", chan, ref_state[chan]);
      errors++;
    end
    if (ref_active[chan] != (old_bank != complete)) begin
      $error("channel %0d reference bank %0d, complete %0d", chan, ref_active[chan], complete);
      errors++;
    end
    if (ref_switch_wb[chan] != complete) begin
      $error("channel %0d switch dump written back %0d, commit complete %0d", chan,
             ref_switch_wb[chan], complete);
      errors++;
    end
    repeat (300) @(posedge clk);
    reg_expect(chan_addr(chan, 8'h04), 32'h3 | (RegW'(ref_active[chan]) << 3), 32'hf);
    if (complete && !guarded) check_outcome(chan, 1, 1'b0, 0);
    else check_outcome(chan, 4, guarded, 0, cause, complete);
    reg_expect(chan_addr(chan, 8'he8), 32'h0, 32'h0000_0f7f);
    reg_expect(chan_addr(chan, 8'hec), RegW'(target));
    reg_expect(chan_addr(chan, 8'h14), RegW'(new_spacing));
    active_cfg = ref_active[chan] ? dut.u_regs.bank1_q[chan] : dut.u_regs.bank0_q[chan];
    if (active_cfg.spacing != (complete ? new_spacing : old_spacing)) begin
      $error("channel %0d active bank spacing %0d, expected %0d", chan, active_cfg.spacing,
             complete ? new_spacing : old_spacing);
      errors++;
    end
    if (bank.lock[chan] || u_rcfg.slot_busy_q != '0 || u_rcfg.slot_held_q[chan]) begin
      $error("channel %0d lock %0d or guard slots %b left after the halt", chan, bank.lock[chan],
             u_rcfg.slot_busy_q);
      errors++;
    end
  endtask

  // One halt: offset -1, 0 or 1 from the switching issue for stop, time lost
  // and band lost. An overrun cannot fall in the issue cycle or the next,
  // because the issue lowers the lag, so it comes while the burst before the
  // switching one (offset -1) or the switching one (offset 1) waits in the
  // prefetch slot of a stalled engine.
  task automatic halt_switch_case(input int cause, input int offset, input bit guarded,
                                  input bit late);
    int chan;
    int waited;
    bit placed;
    bit old_bank;
    logic [SpacingW-1:0] old_spacing;
    logic [SpacingW-1:0] new_spacing;
    logic [PeriodW-1:0] target;
    logic [SecIdxW-1:0] sec;
    chan = 0;
    $display("halt against the switch: cause %0d offset %0d guarded %0d late base %0d", cause,
             offset, guarded, late);
    u_ring.word_period = (cause == CauseOverrun) ? 30 : 50;
    u_engine0.dump_pct = 100;
    u_engine0.late_base_pct = late ? 100 : 0;
    wait_blocks(2);
    repeat (4) @(posedge clk);
    start_channel(chan, 0, 0);
    wait_blocks(3);
    old_spacing = 16'd8192;
    new_spacing = 16'd5000 + 16'(100 * cause) + 16'(10 * (offset + 1)) + 16'(guarded);
    set_lengths(chan, int'(exp_state[chan].code.period) + 6, 20, 20);
    if (guarded) begin
      reg_write(chan_addr(chan, 8'he0), 32'd200);
      ref_guard_len[chan] = 200;
      ref_slot[chan] = 0;
      u_loop.guard_fail_at[chan] = 0;
    end
    old_bank = ref_active[chan];
    commit(chan, guarded, 0, SIG_BPSK1, new_spacing);

    // Target from the reference once the commit is armed at B_eff
    waited = 0;
    while (!sched_rcfg.armed[chan] && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    ref_target(chan, exp_state[chan], exp_words[chan], target, sec);
    watch_chan = chan;
    watch_target = target;
    switch_issue_cycle = -1;
    switch_halt_cycle = -1;
    watch_switch = 1'b1;

    placed = 1'b0;
    waited = 0;
    while (!placed && waited < 100000) begin
      @(negedge clk);
      waited++;
      if (cause == CauseOverrun) begin
        if (issue_now(chan) && ((offset < 0) ? (!wb_pending[chan] && !exp_state[chan].acc[1][0] &&
                                                (exp_state[chan].code.period + 2'd2 == target)) :
                                               next_switches(chan, target))) begin
          u_engine0.stall = 1'b1;
          placed = 1'b1;
        end
      end else if (offset < 0) begin
        if (next_switches(chan, target) && issue_next(chan)) begin
          drive_halt(cause, chan);
          placed = 1'b1;
        end
      end else if (next_switches(chan, target) && issue_now(chan)) begin
        if (offset > 0) @(negedge clk);
        drive_halt(cause, chan);
        placed = 1'b1;
      end
    end
    if (!placed) begin
      $error("switching issue of channel %0d never came", chan);
      errors++;
    end

    // The overrun comes after 158 blocks behind the stalled engine
    if (cause == CauseOverrun) begin
      waited = 0;
      while (switch_halt_cycle < 0 && waited < 400 * SamplesPerBlock) begin
        @(posedge clk);
        waited++;
      end
      repeat (20) @(posedge clk);
      @(negedge clk) u_engine0.stall = 1'b0;
    end
    repeat (400) @(posedge clk);
    watch_switch = 1'b0;

    // Where the halt landed against the switching issue
    if (switch_halt_cycle < 0) begin
      $error("channel %0d never halted", chan);
      errors++;
    end else if (cause == CauseOverrun) begin
      if ((offset < 0) != (switch_issue_cycle < 0)) begin
        $error("overrun of channel %0d at cycle %0d, switching issue at %0d", chan,
               switch_halt_cycle, switch_issue_cycle);
        errors++;
      end
    end else if (offset < 0) begin
      if (switch_issue_cycle >= 0) begin
        $error("channel %0d issued its switching burst at %0d after the halt at %0d", chan,
               switch_issue_cycle, switch_halt_cycle);
        errors++;
      end
    end else if (switch_halt_cycle - switch_issue_cycle != offset) begin
      $error("channel %0d halt at cycle %0d, switching issue at %0d, offset %0d wanted", chan,
             switch_halt_cycle, switch_issue_cycle, offset);
      errors++;
    end

    check_halt_outcome(chan, guarded, cause, offset >= 0, old_bank, old_spacing, new_spacing,
                       target);
    reg_write(chan_addr(chan, 8'h04), 32'h0000_ff00);
    u_engine0.dump_pct = 50;
    u_engine0.late_base_pct = 50;
  endtask

  task automatic test_halt_switch();
    int causes[3] = '{CauseStop, CauseTimeLost, CauseBandLost};
    for (int late = 0; late < 2; late++) begin
      for (int guarded = 0; guarded < 2; guarded++) begin
        foreach (causes[index]) begin
          for (int offset = -1; offset <= 1; offset++) begin
            halt_switch_case(causes[index], offset, guarded[0], late[0]);
          end
        end
      end
    end
    $display("%0d halts kept their commit", halts_kept);
  endtask

  task automatic test_halt_switch_overrun();
    for (int late = 0; late < 2; late++) begin
      for (int guarded = 0; guarded < 2; guarded++) begin
        halt_switch_case(CauseOverrun, -1, guarded[0], late[0]);
        halt_switch_case(CauseOverrun, 1, guarded[0], late[0]);
      end
    end
    $display("%0d halts kept their commit", halts_kept);
  endtask

  function automatic int queued(input rseq_kind_e kind, input int chan);
    int count;
    count = 0;
    foreach (seq_kind_q[index]) begin
      if (seq_kind_q[index] == kind && seq_chan_q[index] == chan) count++;
    end
    return count;
  endfunction

  task automatic wait_queued(input rseq_kind_e kind, input int chan);
    int waited = 0;
    while (queued(kind, chan) == 0 && waited < 400000) begin
      @(posedge clk);
      waited++;
    end
    if (queued(kind, chan) == 0) begin
      $error("no request of kind %0d for channel %0d reached the sequencer", kind, chan);
      errors++;
    end
  endtask

  // A guarded commit whose second integration loses lock, with the bank
  // configuration the tests below expect
  task automatic guard_to_fail(input int chan, input int fail_at);
    chan_mode[chan] = SIG_BPSK1;
    set_lengths(chan, 0, 1, 1);
    u_loop.guard_fail_at[chan] = fail_at;
    ref_guard_len[chan] = 4;
    reg_write(chan_addr(chan, 8'he0), 32'd4);
  endtask

  // A halt while a rollback is with the sequencer: queued behind a paused
  // sequencer on channel 0, in service on channel 1. The rollback finishes,
  // the bank flips back and the shadow follows it, and RESULT reports the
  // abort with the halt's cause and the integrations counted.
  task automatic test_halt_rollback();
    u_ring.word_period = 50;
    wait_blocks(2);
    start_channel(0, 0, 0);
    start_channel(1, 1, 1);
    wait_blocks(4);
    // Channel 0's slot is free again when channel 1 commits
    for (int chan = 0; chan < 2; chan++) begin
      guard_to_fail(chan, 2);
      ref_slot[chan] = 0;
    end

    commit(0, 1'b1, 1, SIG_BPSK1, 16'd6000);
    wait_ref_state(0, REF_GUARD, 400000);
    seq_pause = 1'b1;
    wait_ref_state(0, REF_ROLLBACK, 400000);
    wait_queued(RSEQ_ROLLBACK, 0);
    reg_expect(chan_addr(0, 8'he8), 32'h0000_0828, 32'h0000_0f3f);
    reg_write(chan_addr(0, 8'h00), 32'h1);
    repeat (200) @(posedge clk);
    reg_expect(chan_addr(0, 8'he8), 32'h0000_0828, 32'h0000_0f3f);
    reg_expect(chan_addr(0, 8'h04), 32'h43 | (RegW'(ref_active[0]) << 3), 32'h6f);
    seq_pause = 1'b0;
    wait_ref_state(0, REF_NONE, 100000);
    repeat (300) @(posedge clk);
    reg_expect(chan_addr(0, 8'h04), 32'h3, 32'h7);
    check_outcome(0, 4, 1'b1, 2, CauseStop, 1'b1);
    reg_expect(chan_addr(0, 8'hf8), RegW'(ref_rb_block[0]));
    reg_expect(chan_addr(0, 8'hfc), RegW'(ref_rb_block[0] >> 32));
    reg_expect(chan_addr(0, 8'hf4), RegW'(ref_decide[0]));
    reg_expect(chan_addr(0, 8'h14), 32'd8192);
    reg_expect(chan_addr(0, 8'he8), 32'h0, 32'h0000_0f7f);

    rb_service_delay = 3000;
    commit(1, 1'b1, 0, SIG_BOC11, 16'd7000);
    wait_ref_state(1, REF_ROLLBACK, 400000);
    while (!rb_in_service) @(posedge clk);
    repeat (100) @(posedge clk);
    reg_write(chan_addr(1, 8'h00), 32'h1);
    repeat (100) @(posedge clk);
    reg_expect(chan_addr(1, 8'he8), 32'h0000_0828, 32'h0000_0f3f);
    wait_ref_state(1, REF_NONE, 100000);
    repeat (300) @(posedge clk);
    reg_expect(chan_addr(1, 8'h04), 32'h3, 32'h7);
    check_outcome(1, 4, 1'b1, 2, CauseStop, 1'b1);
    reg_expect(chan_addr(1, 8'hf8), RegW'(ref_rb_block[1]));
    reg_expect(chan_addr(1, 8'h10), cfg_word(1, 1, SIG_BPSK1), 32'hf);
    reg_expect(chan_addr(1, 8'h14), 32'd8192);
    if (rollbacks_served != 2 || u_rcfg.slot_busy_q != '0 || bank.lock[1:0] != '0) begin
      $error("%0d rollbacks served, slots %b, locks %b after the halts", rollbacks_served,
             u_rcfg.slot_busy_q, bank.lock[1:0]);
      errors++;
    end
  endtask

  // Watch of one channel's flips and halt reports while a refused start is checked
  bit refuse_watch = 1'b0;
  int refuse_chan = 0;
  int refuse_flips = 0;
  int refuse_halts = 0;

  always @(posedge clk) begin
    if (rst_n && refuse_watch) begin
      if (bank.flip_valid && int'(bank.flip_chan) == refuse_chan) refuse_flips++;
      if (epoch.halt_valid && int'(epoch.halt_chan) == refuse_chan) refuse_halts++;
    end
  end

  // A start stamp of a halted channel whose rollback is with the sequencer
  // must be refused and leave the channel as it was
  task automatic start_refused(input int chan);
    bit err;
    int waited;
    longint unsigned burst_block;
    logic [RegW-1:0] status_before;
    logic [RegW-1:0] stamp_before;
    logic [RegW-1:0] stamp_high_before;
    bit active_before;
    reg_read(chan_addr(chan, 8'h04), status_before);
    reg_read(chan_addr(chan, 8'h08), stamp_before);
    reg_read(chan_addr(chan, 8'h0c), stamp_high_before);
    active_before = bank.active[chan];
    burst_block = next_block[chan];
    refuse_chan = chan;
    refuse_flips = 0;
    refuse_halts = 0;
    refuse_watch = 1'b1;

    // Request held until its answer, one cycle after it is taken
    ctx.stamp_req  <= 1'b1;
    ctx.stamp_kind <= STAMP_START;
    ctx.stamp_chan <= ChanW'(chan);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!ctx.stamp_ack && waited < 16);
    err = ctx.stamp_err;
    ctx.stamp_req <= 1'b0;
    $display("start stamp of halted channel %0d: ack after %0d cycles, err %0d", chan, waited,
             err);
    if (!ctx.stamp_ack || waited != 2) begin
      $error("start stamp of channel %0d answered after %0d cycles, expected 2", chan, waited);
      errors++;
    end
    if (!err) begin
      $error("start stamp of channel %0d accepted while its rollback is with the sequencer", chan);
      errors++;
    end

    repeat (400) @(posedge clk);
    refuse_watch = 1'b0;
    reg_expect(chan_addr(chan, 8'h04), status_before);
    reg_expect(chan_addr(chan, 8'h08), stamp_before);
    reg_expect(chan_addr(chan, 8'h0c), stamp_high_before);
    reg_expect(chan_addr(chan, 8'h18), 32'h0);
    if (bank.active[chan] != active_before || refuse_flips != 0 || refuse_halts != 0 ||
        epoch.member[chan] || next_block[chan] != burst_block) begin
      $error("channel %0d changed after a refused start: bank %0d to %0d, %0d flips",
             chan, active_before, bank.active[chan], refuse_flips);
      $display("%0d halt reports, member %0d, bursts from block %0d to %0d", refuse_halts,
               epoch.member[chan], burst_block, next_block[chan]);
      errors++;
    end
  endtask

  // A start of a channel halted while its rollback is with the sequencer,
  // queued on channel 0 and in service on channel 1: refused with no change,
  // the rollback finishes as without the request, and a start after it is
  // accepted and tracks
  task automatic test_halt_rollback_start();
    u_ring.word_period = 50;
    wait_blocks(2);
    start_channel(0, 0, 0);
    start_channel(1, 1, 1);
    start_channel(2, 0, 1);
    wait_blocks(4);
    for (int chan = 0; chan < 2; chan++) begin
      guard_to_fail(chan, 2);
      ref_slot[chan] = 0;
    end

    // Rollback queued
    commit(0, 1'b1, 1, SIG_BPSK1, 16'd6000);
    wait_ref_state(0, REF_GUARD, 400000);
    seq_pause = 1'b1;
    wait_ref_state(0, REF_ROLLBACK, 400000);
    wait_queued(RSEQ_ROLLBACK, 0);
    reg_write(chan_addr(0, 8'h00), 32'h1);
    repeat (200) @(posedge clk);
    start_refused(0);
    if (queued(RSEQ_ROLLBACK, 0) != 1 || ref_state[0] != REF_ROLLBACK) begin
      $error("rollback of channel 0 left the queue while the start was refused");
      errors++;
    end
    seq_pause = 1'b0;
    wait_ref_state(0, REF_NONE, 100000);
    repeat (300) @(posedge clk);
    reg_expect(chan_addr(0, 8'h04), 32'h3, 32'h7);
    check_outcome(0, 4, 1'b1, 2, CauseStop, 1'b1);
    reg_expect(chan_addr(0, 8'hf8), RegW'(ref_rb_block[0]));
    start_channel(0, 0, 0);

    // Rollback in service
    rb_service_delay = 3000;
    commit(1, 1'b1, 0, SIG_BOC11, 16'd7000);
    wait_ref_state(1, REF_ROLLBACK, 400000);
    while (!rb_in_service) @(posedge clk);
    repeat (100) @(posedge clk);
    reg_write(chan_addr(1, 8'h00), 32'h1);
    repeat (100) @(posedge clk);
    start_refused(1);
    if (!rb_in_service || ref_state[1] != REF_ROLLBACK) begin
      $error("rollback of channel 1 ended before the refused start was checked");
      errors++;
    end
    wait_ref_state(1, REF_NONE, 100000);
    repeat (300) @(posedge clk);
    reg_expect(chan_addr(1, 8'h04), 32'h3, 32'h7);
    check_outcome(1, 4, 1'b1, 2, CauseStop, 1'b1);
    reg_expect(chan_addr(1, 8'hf8), RegW'(ref_rb_block[1]));
    start_channel(1, 1, 1);

    wait_blocks(8);
    drain();
    check_quiet_lags();
    if (rollbacks_served != 2 || u_rcfg.slot_busy_q != '0 || bank.lock[1:0] != '0) begin
      $error("%0d rollbacks served, slots %b, locks %b after the restarts", rollbacks_served,
             u_rcfg.slot_busy_q, bank.lock[1:0]);
      errors++;
    end
  endtask

  // A halt while the guard snapshot waits: in the sequencer's queue (channel
  // 0), not yet taken by the sequencer (channel 1), and queued behind several
  // software snapshots (channel 2). The snapshot is dropped, the slot freed,
  // the commit aborted with the old bank, and the software snapshots are all
  // served.
  task automatic test_halt_guard_snap();
    u_ring.word_period = 50;
    wait_blocks(2);
    for (int chan = 0; chan < 7; chan++) start_channel(chan, chan % 2, chan % 2);
    wait_blocks(4);
    for (int chan = 0; chan < 3; chan++) begin
      guard_to_fail(chan, 0);
      ref_slot[chan] = 0;
    end

    seq_pause = 1'b1;
    commit(0, 1'b1, 1, SIG_BPSK1, 16'd6000);
    wait_queued(RSEQ_GUARD_SNAP, 0);
    reg_expect(chan_addr(0, 8'he8), 32'h0000_0809, 32'h0000_0f3f);
    reg_write(chan_addr(0, 8'h00), 32'h1);
    repeat (20) @(posedge clk);
    if (queued(RSEQ_GUARD_SNAP, 0) != 0) begin
      $error("guard snapshot of channel 0 still queued after the halt");
      errors++;
    end
    check_outcome(0, 4, 1'b1, 0, CauseStop);
    reg_expect(chan_addr(0, 8'h14), 32'd6000);
    seq_pause = 1'b0;

    seq_ack_off = 1'b1;
    commit(1, 1'b1, 0, SIG_BOC11, 16'd7000);
    while (!(rcfg_seq.req && rcfg_seq.kind == RSEQ_GUARD_SNAP && rcfg_seq.chan == 1))
      @(posedge clk);
    repeat (20) @(posedge clk);
    reg_write(chan_addr(1, 8'h00), 32'h1);
    repeat (20) @(posedge clk);
    if (rcfg_seq.req && rcfg_seq.kind == RSEQ_GUARD_SNAP) begin
      $error("guard snapshot request of channel 1 not withdrawn after the halt");
      errors++;
    end
    seq_ack_off = 1'b0;
    check_outcome(1, 4, 1'b1, 0, CauseStop);
    reg_expect(chan_addr(1, 8'h14), 32'd7000);

    soft_delay = 3000;
    for (int chan = 3; chan < 7; chan++) reg_write(chan_addr(chan, 8'he4), 32'h1);
    repeat (100) @(posedge clk);
    commit(2, 1'b1, 1, SIG_BPSK1, 16'd6500);
    wait_queued(RSEQ_GUARD_SNAP, 2);
    if (queued(RSEQ_SOFT_SNAP, 4) + queued(RSEQ_SOFT_SNAP, 5) + queued(RSEQ_SOFT_SNAP, 6) < 2) begin
      $error("guard snapshot of channel 2 is not queued behind the software snapshots");
      errors++;
    end
    reg_write(chan_addr(2, 8'h00), 32'h1);
    repeat (20) @(posedge clk);
    if (queued(RSEQ_GUARD_SNAP, 2) != 0) begin
      $error("guard snapshot of channel 2 still queued after the halt");
      errors++;
    end
    check_outcome(2, 4, 1'b1, 0, CauseStop);
    reg_expect(chan_addr(2, 8'h10), cfg_word(2, 1, SIG_BPSK1), 32'hf);
    while (soft_served < 4 && cycle < max_cycles) @(posedge clk);
    repeat (50) @(posedge clk);
    if (guard_snaps != 0 || soft_served != 4 || u_rcfg.slot_busy_q != '0 || bank.lock[2:0] != '0)
    begin
      $error("%0d guard and %0d software snapshots served, slots %b, locks %b", guard_snaps,
             soft_served, u_rcfg.slot_busy_q, bank.lock[2:0]);
      errors++;
    end
    for (int chan = 0; chan < 3; chan++) begin
      reg_expect(chan_addr(chan, 8'h04), 32'h3 | (RegW'(ref_active[chan]) << 3), 32'hf);
    end
    for (int chan = 3; chan < 7; chan++) check_still_tracking(chan);
  endtask

// Commit reference, sequencer and code generator stand-ins and the commit
// tests of the scheduler testbench, included into lfg_tb_chan_sched

  // Reference commit state per channel
  typedef enum int {
    REF_NONE,
    REF_PENDING,
    REF_ARMED,
    REF_GUARD,
    REF_ROLLBACK,
    REF_ABORTED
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
    bit aborted_burst = 1'b0;
    chan = int'(desc.chan);
    // A burst issued before the halt of an armed commit may reach the engine
    // after it, with the armed switch or with none, and either is taken once
    if (ref_state[chan] == REF_ABORTED) begin
      ref_state[chan] = (desc.sw.valid) ? REF_ARMED : REF_NONE;
      aborted_burst = 1'b1;
    end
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
    if (aborted_burst) begin
      $display("channel %0d block %0d reached the engine after the halt, switch %0d", chan, block,
               desc.sw.valid);
      ref_state[chan] = REF_NONE;
    end
  endtask

  // Completion at the write-back whose next base reaches the target period
  task automatic ref_write_back(input burst_wb_t wb);
    int chan;
    chan = int'(wb.chan);
    if (ref_state[chan] != REF_ARMED) return;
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
      if (rcfg_seq.req && !rcfg_seq.ack && $urandom_range(2) == 0) begin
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
      if (rst_n && seq_kind_q.size() > 0) begin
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
            ref_outcome[chan] = 3;
            seq_done(kind, chan);
          end
          default: begin
            repeat (soft_delay) @(posedge clk);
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
    ref_state[chan] = (ref_state[chan] == REF_ARMED) ? REF_ABORTED : REF_NONE;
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

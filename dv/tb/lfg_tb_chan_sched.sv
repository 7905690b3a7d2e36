// Scheduler testbench: behavioural ring, engines, window generators and loop,
// with the reconfiguration unit and stand-ins for its other peers
module lfg_tb_chan_sched;
  import lfg_pkg::*;

  // Cycle watchdog; a test's configuration may set a tighter one with +max_cycles
  localparam int unsigned DefaultMaxCycles = 20_000_000;
  int unsigned max_cycles = DefaultMaxCycles;
  localparam logic [ApbAddrW-1:0] WindowBase = 20'h10000;
  localparam logic [ApbAddrW-1:0] GlobalBase = 20'h01000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  lfg_ring_rd_if rd0 ();
  lfg_ring_rd_if rd1 ();
  lfg_ring_status_if status ();
  lfg_chip_if chip0 ();
  lfg_chip_if chip1 ();
  lfg_burst_if burst0 ();
  lfg_burst_if burst1 ();
  lfg_loop_upd_if upd ();
  lfg_epoch_if epoch ();
  lfg_ctx_if ctx ();
  lfg_bank_if bank ();
  lfg_reg_if reg_bus ();
  lfg_reg_if rcfg_bus ();
  lfg_sched_rcfg_if sched_rcfg ();
  lfg_guard_if guard ();
  lfg_integ_if integ ();
  lfg_code_query_if query ();
  lfg_rcfg_seq_if rcfg_seq ();

  logic [NumChannels-1:0] chan_irq_set;
  logic lock_lost_valid = 1'b0;
  logic [ChanW-1:0] lock_lost_chan = '0;
  logic [NumEngines-1:0] evt_valid;
  logic [NumEngines-1:0][ChanW-1:0] evt_chan;
  logic [NumEngines-1:0] evt_dump;

  lfg_chan_sched dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd0            (rd0),
      .rd1            (rd1),
      .status         (status),
      .chip0          (chip0),
      .chip1          (chip1),
      .burst0         (burst0),
      .burst1         (burst1),
      .upd            (upd),
      .epoch          (epoch),
      .ctx            (ctx),
      .bank           (bank),
      .reg_bus        (reg_bus),
      .rcfg           (sched_rcfg),
      .chan_irq_set   (chan_irq_set),
      .lock_lost_valid(lock_lost_valid),
      .lock_lost_chan (lock_lost_chan)
  );

  lfg_tb_sched_ring u_ring (
      .clk   (clk),
      .rst_n (rst_n),
      .status(status),
      .rd0   (rd0),
      .rd1   (rd1)
  );

  lfg_tb_sched_codegen u_code0 (
      .clk  (clk),
      .rst_n(rst_n),
      .chip (chip0)
  );

  lfg_tb_sched_codegen u_code1 (
      .clk  (clk),
      .rst_n(rst_n),
      .chip (chip1)
  );

  lfg_tb_sched_engine u_engine0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .burst    (burst0),
      .evt_valid(evt_valid[0]),
      .evt_chan (evt_chan[0]),
      .evt_dump (evt_dump[0])
  );

  lfg_tb_sched_engine u_engine1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .burst    (burst1),
      .evt_valid(evt_valid[1]),
      .evt_chan (evt_chan[1]),
      .evt_dump (evt_dump[1])
  );

  lfg_tb_sched_loop u_loop (
      .clk      (clk),
      .rst_n    (rst_n),
      .evt_valid(evt_valid),
      .evt_chan (evt_chan),
      .evt_dump (evt_dump),
      .upd      (upd),
      .integ    (integ),
      .guard    (guard)
  );

  lfg_reconfig u_rcfg (
      .clk    (clk),
      .rst_n  (rst_n),
      .sched  (sched_rcfg),
      .bank   (bank),
      .guard  (guard),
      .integ  (integ),
      .query  (query),
      .seq    (rcfg_seq),
      .reg_bus(rcfg_bus)
  );

  // Scoreboard
  int errors = 0;
  int bursts_seen = 0;
  int latches_seen = 0;
  bit tracking[NumChannels];
  int chan_band[NumChannels];
  int chan_engine[NumChannels];
  sig_mode_e chan_mode[NumChannels];
  bit halted_seen[NumChannels];
  bit irq_seen[NumChannels];
  longint unsigned next_block[NumChannels];
  eng_state_t exp_state[NumChannels];
  loop_words_t exp_words[NumChannels];
  bit wb_pending[NumChannels];
  int events_out[NumChannels];
  chip_req_t last_req[NumEngines];
  bit req_seen[NumEngines];
  longint unsigned blocks_prev;
  int unsigned cycle = 0;

  // Time each channel has been free to issue, as far as the testbench can see: written back,
  // events retired and no window requested since
  bit window_asked[NumChannels];
  bit chan_free[NumChannels];
  int unsigned free_since[NumChannels];

  // Epoch grid, T_e = epoch_base + e * epoch_period
  bit epochs_on = 1'b0;
  longint unsigned epoch_base = 1000;
  longint unsigned epoch_period = 3000;

  `include "lfg_tb_sched_rcfg.svh"

  function automatic longint unsigned epoch_tick(input longint unsigned index);
    return epoch_base + index * epoch_period;
  endfunction

  function automatic longint unsigned first_epoch_from(input longint unsigned tick);
    longint unsigned index = 0;
    while (epoch_tick(index) < tick) index++;
    return index;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    blocks_prev <= u_ring.blocks_done;
    if (cycle > max_cycles) begin
      $error("watchdog: no end after %0d cycles", max_cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Open epochs: an epoch is fixed one period before the writer reaches it
  always @(posedge clk) begin
    longint unsigned writer_tick;
    longint signed   newest;
    writer_tick = u_ring.words_written * SamplesPerWord;
    newest = -1;
    if (epochs_on) begin
      while (epoch_tick(newest + 1) <= writer_tick + epoch_period) newest++;
    end
    for (int entry = 0; entry < OpenEpochs; entry++) begin
      longint signed index;
      index = newest - entry;
      epoch.entry[entry].valid <= epochs_on && (index >= 0);
      epoch.entry[entry].index <= EpochW'(index);
      epoch.entry[entry].tick  <= TickW'(epoch_tick(index));
    end
  end

  function automatic chip_window_t window_of(input chip_req_t req);
    return u_code0.window_of(req);
  endfunction

  // Burst checks against the reference kept here
  task automatic check_desc(input int engine, input burst_desc_t desc,
                            input burst_samples_t samples);
    int chan;
    longint unsigned block;
    longint unsigned sum;
    logic [WinOffW-1:0] advance;
    bit latch;
    longint unsigned latch_off;
    longint unsigned tick;
    chan  = int'(desc.chan);
    block = next_block[chan];
    bursts_seen++;
    if (!tracking[chan]) begin
      $error("burst for channel %0d that is not tracking", chan);
      errors++;
      return;
    end
    if (wb_pending[chan] || events_out[chan] != 0) begin
      $error("channel %0d issued with write-back %0d and %0d events outstanding", chan,
             wb_pending[chan], events_out[chan]);
      errors++;
    end
    if (engine != expected_engine(chan)) begin
      $error("channel %0d ran on engine %0d, configured for %0d (cycle %0d, commit state %0d)",
             chan, engine, expected_engine(chan), cycle, ref_state[chan]);
      $display("active %0d switched %0d bank0 %h bank1 %h", dut.active[chan], dut.switched[chan],
               dut.u_regs.bank0_q[chan], dut.u_regs.bank1_q[chan]);
      errors++;
    end
    check_switch(engine, desc, block);
    if (desc.block != BlockW'(block)) begin
      $error("channel %0d block %0d, expected %0d", chan, desc.block, block);
      errors++;
    end
    if (block >= u_ring.blocks_done) begin
      $error("channel %0d block %0d issued before it was complete", chan, block);
      errors++;
    end
    if (desc.two_bit !== u_ring.block_two_bit(chan_band[chan], block)) begin
      $error("channel %0d block %0d width %0d, expected %0d", chan, block, desc.two_bit,
             u_ring.block_two_bit(chan_band[chan], block));
      errors++;
    end
    for (int word = 0; word < WordsPerBlock; word++) begin
      if (samples[word] !== u_ring.pattern(chan_band[chan], block * WordsPerBlock + word)) begin
        $error("channel %0d block %0d word %0d wrong samples", chan, block, word);
        errors++;
      end
    end
    if (desc.st !== exp_state[chan]) begin
      $error("channel %0d block %0d engine state differs from the last write-back", chan, block);
      errors++;
    end
    if (desc.words !== exp_words[chan]) begin
      $error("channel %0d block %0d loop words %h, expected %h", chan, block, desc.words,
             exp_words[chan]);
      errors++;
    end
    sum = longint'(desc.st.code_frac) + (longint'(desc.words.code_fw) << 9);
    advance = WinOffW'(sum >> 32);
    if (!req_seen[engine] || last_req[engine].chan != desc.chan ||
        last_req[engine].advance != advance || last_req[engine].base != desc.st.code ||
        last_req[engine].bank != desc.bank) begin
      $error("channel %0d block %0d window request wrong (advance %0d, expected %0d)", chan, block,
             last_req[engine].advance, advance);
      errors++;
    end
    if (desc.window !== window_of(last_req[engine])) begin
      $error("channel %0d block %0d window differs from the generator's answer", chan, block);
      errors++;
    end
    req_seen[engine] = 1'b0;
    latch = 1'b0;
    latch_off = 0;
    if (epochs_on) begin
      tick = epoch_tick(desc.st.next_epoch);
      if (tick >= block * SamplesPerBlock && tick < (block + 1) * SamplesPerBlock) begin
        latch = 1'b1;
        latch_off = tick - block * SamplesPerBlock;
      end
    end
    if (desc.latch != latch || (latch && desc.latch_off != SampleInBlockW'(latch_off))) begin
      $error("channel %0d block %0d latch %0d at %0d, expected %0d at %0d", chan, block,
             desc.latch, desc.latch_off, latch, latch_off);
      errors++;
    end
    if (desc.latch) latches_seen++;
    next_block[chan]   = block + 1;
    wb_pending[chan]   = 1'b1;
    window_asked[chan] = 1'b0;
  endtask

  // Monitors
  always @(posedge clk) begin
    if (rst_n) begin
      if (chip0.req_valid && chip0.req_ready) begin
        last_req[0] = chip0.req;
        req_seen[0] = 1'b1;
      end
      if (chip1.req_valid && chip1.req_ready) begin
        last_req[1] = chip1.req;
        req_seen[1] = 1'b1;
      end
      if (burst0.desc_valid && burst0.desc_ready) check_desc(0, burst0.desc, burst0.samples);
      if (burst1.desc_valid && burst1.desc_ready) check_desc(1, burst1.desc, burst1.samples);
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (evt_valid[engine]) events_out[evt_chan[engine]]++;
      end
      if (upd.retire_valid) events_out[upd.retire_chan]--;
      if (upd.upd_valid) exp_words[upd.upd.chan] = upd.upd.words;
      if (burst0.wb_valid) begin
        exp_state[burst0.wb.chan]  = burst0.wb.st;
        wb_pending[burst0.wb.chan] = 1'b0;
        ref_write_back(burst0.wb);
      end
      if (burst1.wb_valid) begin
        exp_state[burst1.wb.chan]  = burst1.wb.st;
        wb_pending[burst1.wb.chan] = 1'b0;
        ref_write_back(burst1.wb);
      end
      if (epoch.halt_valid) halted_seen[epoch.halt_chan] = 1'b1;
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (chan_irq_set[chan]) irq_seen[chan] = 1'b1;
      end

      // Free time
      if (chip0.req_valid) window_asked[chip0.req.chan] = 1'b1;
      if (chip1.req_valid) window_asked[chip1.req.chan] = 1'b1;
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (!tracking[chan] || halted_seen[chan] || wb_pending[chan] || events_out[chan] != 0 ||
            window_asked[chan]) begin
          chan_free[chan] = 1'b0;
        end else if (!chan_free[chan]) begin
          chan_free[chan]  = 1'b1;
          free_since[chan] = cycle;
        end
      end
    end
  end

  // Register bus
  task automatic reg_access(input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [RegW-1:0] wdata, input logic [3:0] wstrb,
                            output logic [RegW-1:0] rdata, output logic err);
    int waited = 0;
    bit to_rcfg;
    to_rcfg = (addr[19:16] == 4'h1) && (addr[7:0] >= 8'he0);
    // A request right after another waits a cycle, so the previous release
    // lands first. Verilator commits the release after this request when both
    // fall in one time step, and the request would be lost.
    if (reg_bus.req || rcfg_bus.req) begin
      @(posedge clk);
    end
    reg_bus.req    <= !to_rcfg;
    rcfg_bus.req   <= to_rcfg;
    reg_bus.write  <= write;
    reg_bus.addr   <= addr;
    reg_bus.wdata  <= wdata;
    reg_bus.wstrb  <= wstrb;
    rcfg_bus.write <= write;
    rcfg_bus.addr  <= addr;
    rcfg_bus.wdata <= wdata;
    rcfg_bus.wstrb <= wstrb;
    do begin
      @(posedge clk);
      waited++;
    end while (!(to_rcfg ? rcfg_bus.ack : reg_bus.ack) && waited < 64);
    if (!(to_rcfg ? rcfg_bus.ack : reg_bus.ack)) begin
      $error("register access at %h not answered in 64 cycles", addr);
      errors++;
    end
    rdata = to_rcfg ? rcfg_bus.rdata : reg_bus.rdata;
    err   = to_rcfg ? rcfg_bus.err : reg_bus.err;
    reg_bus.req  <= 1'b0;
    rcfg_bus.req <= 1'b0;
  endtask

  task automatic reg_write(input logic [ApbAddrW-1:0] addr, input logic [RegW-1:0] data,
                           input bit expect_err = 1'b0);
    logic [RegW-1:0] rdata;
    logic err;
    reg_access(1'b1, addr, data, 4'hf, rdata, err);
    if (err != expect_err) begin
      $error("write %h to %h: err %0d, expected %0d", data, addr, err, expect_err);
      errors++;
    end
  endtask

  task automatic reg_read(input logic [ApbAddrW-1:0] addr, output logic [RegW-1:0] data,
                          input bit expect_err = 1'b0);
    logic err;
    reg_access(1'b0, addr, '0, 4'h0, data, err);
    if (err != expect_err) begin
      $error("read of %h: err %0d, expected %0d", addr, err, expect_err);
      errors++;
    end
  endtask

  task automatic reg_expect(input logic [ApbAddrW-1:0] addr, input logic [RegW-1:0] expected,
                            input logic [RegW-1:0] mask = '1);
    logic [RegW-1:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      $error("read of %h gave %h, expected %h (mask %h)", addr, data, expected, mask);
      errors++;
    end
  endtask

  function automatic logic [ApbAddrW-1:0] chan_addr(input int chan, input logic [7:0] offset);
    return WindowBase + ApbAddrW'(chan * 256) + ApbAddrW'(offset);
  endfunction

  // Sequencer side of the context interface
  task automatic stamp(input stamp_kind_e kind, input int chan, output bit err,
                       output longint unsigned block, output longint unsigned expected);
    longint unsigned blocks_before;
    ctx.stamp_req  <= 1'b1;
    ctx.stamp_kind <= kind;
    ctx.stamp_chan <= ChanW'(chan);
    blocks_before = u_ring.blocks_done;
    @(posedge clk);
    while (!ctx.stamp_ack) begin
      blocks_before = u_ring.blocks_done;
      @(posedge clk);
    end
    err = ctx.stamp_err;
    block = ctx.stamp_block;
    expected = blocks_before + 1;
    ctx.stamp_req <= 1'b0;
  endtask

  task automatic ctx_write(input int chan, input bit start, input eng_state_t state,
                           input loop_words_t words);
    ctx.wr_req   <= 1'b1;
    ctx.wr_chan  <= ChanW'(chan);
    ctx.wr_start <= start;
    ctx.wr_state <= state;
    ctx.wr_words <= words;
    @(posedge clk);
    while (!ctx.wr_ack) @(posedge clk);
    ctx.wr_req <= 1'b0;
  endtask

  task automatic ctx_read(input int chan, output eng_state_t state, output loop_words_t words);
    ctx.rd_req  <= 1'b1;
    ctx.rd_chan <= ChanW'(chan);
    @(posedge clk);
    while (!ctx.rd_valid) @(posedge clk);
    state = ctx.rd_state;
    words = ctx.rd_words;
    ctx.rd_req <= 1'b0;
  endtask

  task automatic release_chan(input int chan);
    ctx.release_req  <= 1'b1;
    ctx.release_chan <= ChanW'(chan);
    @(posedge clk);
    ctx.release_req <= 1'b0;
  endtask

  function automatic eng_state_t random_state(input int chan);
    eng_state_t state;
    state = '0;
    state.car_cycles = $urandom;
    state.car_phase = $urandom;
    state.code_frac = $urandom;
    state.code.period = $urandom;
    state.code.chip = ChipW'($urandom_range(1022));
    state.acc[2] = AccW'(chan);
    state.partial = 1'b1;
    return state;
  endfunction

  function automatic loop_words_t random_words();
    loop_words_t words;
    words.car_fw  = $urandom;
    words.code_fw = $urandom_range(32'h4400_0000);
    return words;
  endfunction

  // Start a channel the way the sequencer does, and check the stamp
  task automatic start_channel(input int chan, input int band, input int engine,
                               input bit expect_ok = 1'b1);
    bit err;
    longint unsigned block;
    longint unsigned expected;
    eng_state_t state;
    loop_words_t words;
    bit bank_before;
    reg_write(chan_addr(chan, 8'h10), RegW'(band | (engine << 1)));
    reg_write(chan_addr(chan, 8'h14), 32'd8192);
    stamp(STAMP_START, chan, err, block, expected);
    if (err == expect_ok) begin
      $error("start stamp of channel %0d: err %0d", chan, err);
      errors++;
    end
    if (err) return;
    if (block != expected) begin
      $error("channel %0d B_eff %0d, expected %0d", chan, block, expected);
      errors++;
    end
    state = random_state(chan);
    state.next_epoch = EpochW'(first_epoch_from(block * SamplesPerBlock));
    words = random_words();
    exp_state[chan] = state;
    exp_words[chan] = words;
    next_block[chan] = block;
    wb_pending[chan] = 1'b0;
    window_asked[chan] = 1'b0;
    events_out[chan] = 0;
    tracking[chan] = 1'b1;
    chan_band[chan] = band;
    chan_engine[chan] = engine;
    chan_mode[chan] = SIG_BPSK1;
    halted_seen[chan] = 1'b0;
    ref_state[chan] = REF_NONE;
    bank_before = bank.active[chan];
    ctx_write(chan, 1'b1, state, words);
    repeat (2) @(posedge clk);
    if (bank.active[chan] == bank_before) begin
      $error("channel %0d start did not flip the active bank", chan);
      errors++;
    end
    ref_active[chan] = !bank_before;
    reg_expect(chan_addr(chan, 8'h04), 32'h1, 32'h7);
    reg_expect(chan_addr(chan, 8'h08), RegW'(block));
    reg_expect(chan_addr(chan, 8'h10), RegW'(band | (engine << 1)), 32'hf);
    release_chan(chan);
  endtask

  task automatic wait_blocks(input int count);
    longint unsigned target;
    target = u_ring.blocks_done + count;
    while (u_ring.blocks_done < target) @(posedge clk);
  endtask

  // Stop the writer and let every tracking channel catch up
  task automatic drain();
    @(negedge clk) u_ring.running = 1'b0;
    repeat (30000) begin
      bit busy;
      @(posedge clk);
      busy = 1'b0;
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (tracking[chan] && !halted_seen[chan] &&
            (next_block[chan] != u_ring.blocks_done || wb_pending[chan] || events_out[chan] != 0))
          busy = 1'b1;
      end
      if (!busy) break;
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (tracking[chan] && !halted_seen[chan]) begin
        if (next_block[chan] != u_ring.blocks_done) begin
          $error("channel %0d stopped at block %0d, writer at %0d", chan, next_block[chan],
                 u_ring.blocks_done);
          errors++;
        end
      end
    end
  endtask

  task automatic check_quiet_lags();
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (tracking[chan] && !halted_seen[chan]) begin
        reg_expect(chan_addr(chan, 8'h18), 32'h0);
        reg_expect(chan_addr(chan, 8'h04), 32'h2, 32'h7);
        if (!epoch.member[chan]) begin
          $error("tracking channel %0d is not an epoch member", chan);
          errors++;
        end
      end
    end
  endtask

  task automatic reset_models();
    for (int chan = 0; chan < NumChannels; chan++) begin
      ref_state[chan] = REF_NONE;
      ref_active[chan] = 1'b0;
      u_loop.guard_on[chan] = 1'b0;
      tracking[chan] = 1'b0;
      halted_seen[chan] = 1'b0;
      irq_seen[chan] = 1'b0;
      wb_pending[chan] = 1'b0;
      events_out[chan] = 0;
      window_asked[chan] = 1'b0;
      chan_free[chan] = 1'b0;
    end
    req_seen = '{default: 1'b0};
  endtask

  task automatic idle_inputs();
    rcfg_bus.req <= 1'b0;
    rcfg_bus.write <= 1'b0;
    rcfg_bus.addr <= '0;
    rcfg_bus.wdata <= '0;
    rcfg_bus.wstrb <= '0;
    reg_bus.req <= 1'b0;
    reg_bus.write <= 1'b0;
    reg_bus.addr <= '0;
    reg_bus.wdata <= '0;
    reg_bus.wstrb <= '0;
    ctx.stamp_req <= 1'b0;
    ctx.stamp_kind <= STAMP_START;
    ctx.stamp_chan <= '0;
    ctx.rd_req <= 1'b0;
    ctx.rd_chan <= '0;
    ctx.wr_req <= 1'b0;
    ctx.wr_chan <= '0;
    ctx.wr_start <= 1'b0;
    ctx.wr_state <= '0;
    ctx.wr_words <= '0;
    ctx.release_req <= 1'b0;
    ctx.release_chan <= '0;
  endtask

  // Tests
  task automatic test_basic();
    bit err;
    longint unsigned block;
    longint unsigned expected;
    eng_state_t state;
    loop_words_t words;
    logic [RegW-1:0] data;
    int chan;

    // Epochs well above 1 kHz, still inside what four open epochs cover at this lag
    u_ring.word_period = 100;
    epoch_period = 20000;
    epochs_on = 1'b1;
    wait_blocks(2);
    for (chan = 0; chan < 8; chan++) start_channel(chan, chan % 2, (chan / 2) % 2);
    wait_blocks(40);

    // Snapshot: the read waits until the channel stands blocks_before B_eff
    chan = 3;
    stamp(STAMP_SNAPSHOT, chan, err, block, expected);
    if (err || block != expected) begin
      $error("snapshot stamp err %0d block %0d expected %0d", err, block, expected);
      errors++;
    end
    ctx_read(chan, state, words);
    if (next_block[chan] != block || state !== exp_state[chan] || words !== exp_words[chan]) begin
      $error("snapshot of channel %0d at block %0d (B_eff %0d) read the wrong state", chan,
             next_block[chan], block);
      errors++;
    end
    // The hold stays until the sequencer releases it
    repeat (2000) @(posedge clk);
    if (next_block[chan] != block) begin
      $error("channel %0d ran past its snapshot hold at %0d", chan, block);
      errors++;
    end
    release_chan(chan);
    // Restore of a tracking channel lands at its B_eff
    chan = 4;
    stamp(STAMP_RESTORE, chan, err, block, expected);
    if (err || block != expected) begin
      $error("restore stamp err %0d block %0d expected %0d", err, block, expected);
      errors++;
    end
    state = random_state(chan);
    state.next_epoch = EpochW'(first_epoch_from(block * SamplesPerBlock));
    words = random_words();
    ctx_write(chan, 1'b0, state, words);
    if (next_block[chan] != block) begin
      $error("restore of channel %0d written at block %0d, B_eff %0d", chan, next_block[chan],
             block);
      errors++;
    end
    exp_state[chan] = state;
    exp_words[chan] = words;
    reg_expect(chan_addr(chan, 8'h1c), RegW'(state.next_epoch));
    repeat (3000) @(posedge clk);
    if (next_block[chan] != block) begin
      $error("channel %0d ran past its hold at %0d", chan, block);
      errors++;
    end
    release_chan(chan);

    // Stamps that must fail
    stamp(STAMP_START, 0, err, block, expected);
    if (!err) begin
      $error("start of a tracking channel was stamped");
      errors++;
    end
    stamp(STAMP_RESTORE, 20, err, block, expected);
    if (!err) begin
      $error("restore of an idle channel was stamped");
      errors++;
    end
    stamp(STAMP_COMMIT, 1, err, block, expected);
    if (!err) begin
      $error("commit stamp from the sequencer was taken");
      errors++;
    end

    // Build up lag across the ring wrap, then catch up
    @(negedge clk) u_engine0.stall = 1'b1;
    wait_blocks(30);
    @(negedge clk) u_engine0.stall = 1'b0;
    wait_blocks(100);
    reg_read(GlobalBase + 20'h14, data);
    if (data < 29) begin
      $error("MAX_LAG %0d after a stall of 30 blocks", data);
      errors++;
    end
    drain();
    check_quiet_lags();
    reg_read(GlobalBase + 20'h00, data);
    reg_read(GlobalBase + 20'h0c, data);
    begin
      logic [RegW-1:0] other;
      reg_read(GlobalBase + 20'h10, other);
      if (data + other != RegW'(bursts_seen)) begin
        $error("burst counters %0d + %0d, bursts seen %0d", data, other, bursts_seen);
        errors++;
      end
    end
  endtask

  task automatic test_overrun();
    longint unsigned lag;
    logic [RegW-1:0] data;
    u_ring.word_period = 30;
    wait_blocks(2);
    start_channel(0, 0, 0);
    start_channel(1, 1, 1);
    wait_blocks(2);
    @(negedge clk) u_engine1.stall = 1'b1;
    wait_blocks(50);
    @(posedge clk);
    lag = u_ring.blocks_done - next_block[1] - 1;
    reg_read(chan_addr(1, 8'h18), data);
    if (data != RegW'(lag) && data != RegW'(lag + 1)) begin
      $error("channel 1 LAG %0d, expected %0d", data, lag);
      errors++;
    end
    wait (halted_seen[1] || cycle > 200000);
    if (!halted_seen[1]) begin
      $error("channel 1 never halted");
      errors++;
    end
    lag = u_ring.blocks_done - next_block[1];
    if (lag != LagOverrun + 1) begin
      $error("channel 1 halted at lag %0d", lag);
      errors++;
    end
    repeat (4) @(posedge clk);
    reg_expect(chan_addr(1, 8'h04), 32'h0000_0103, 32'hff07);
    reg_expect(chan_addr(0, 8'h04), 32'h0000_0002, 32'hff07);
    reg_expect(GlobalBase + 20'h14, LagOverrun);
    if (!irq_seen[1] || irq_seen[0]) begin
      $error("channel interrupt sets wrong: %0d %0d", irq_seen[0], irq_seen[1]);
      errors++;
    end
    if (epoch.member[1] || !epoch.member[0]) begin
      $error("membership after overrun wrong");
      errors++;
    end
    reg_write(chan_addr(1, 8'h04), 32'h0000_0100);
    reg_expect(chan_addr(1, 8'h04), 32'h0000_0003, 32'hff07);
    @(negedge clk) u_engine1.stall = 1'b0;
    drain();
    check_quiet_lags();
  endtask

  task automatic test_time_lost();
    bit err;
    longint unsigned block;
    longint unsigned expected;
    u_ring.word_period = 40;
    wait_blocks(2);
    for (int chan = 0; chan < 6; chan++) start_channel(chan, chan % 2, chan / 3);
    wait_blocks(10);
    u_ring.time_lost_pulse(2'b10);
    repeat (NumChannels + 8) @(posedge clk);
    for (int chan = 0; chan < 6; chan++) begin
      reg_expect(chan_addr(chan, 8'h04), (chan % 2) ? 32'h0603 : 32'h0203, 32'hff07);
      if (!halted_seen[chan] || epoch.member[chan] || !irq_seen[chan]) begin
        $error("channel %0d after time lost: halt %0d member %0d irq %0d", chan, halted_seen[chan],
               epoch.member[chan], irq_seen[chan]);
        errors++;
      end
    end
    if (halted_seen[6]) begin
      $error("idle channel 6 reported as halted");
      errors++;
    end
    // A write clears only the cause bits written as one
    reg_write(chan_addr(1, 8'h04), 32'h0000_0200);
    reg_expect(chan_addr(1, 8'h04), 32'h0000_0403, 32'hff07);
    // A stamp has no block to count from until the next block completes
    stamp(STAMP_START, 0, err, block, expected);
    if (!err) begin
      $error("start stamped blocks_before any block after time lost");
      errors++;
    end
    wait_blocks(1);
    repeat (2) @(posedge clk);
    start_channel(0, 0, 1);
    start_channel(1, 1, 0);
    wait_blocks(10);
    drain();
    check_quiet_lags();
  endtask

  // Many channels of one engine halt in one cycle while others of that engine wait. The
  // specification's bound for a waiting channel is set by the channels on its engine while it
  // waits, so the halt must not shorten it. Both tests check that the scenario really has a
  // channel waiting past the bound of the channels left, from the testbench's own view of the
  // waits.
  localparam int unsigned SlotCycles = 68;
  localparam int unsigned LatencyCycles = 200;

  function automatic int unsigned free_time(input int chan);
    return chan_free[chan] ? cycle - free_since[chan] : 0;
  endfunction

  // Blocks complete and not yet handed to an engine. It reads -1 right after a start.
  function automatic longint signed bench_lag(input int chan);
    return longint'(u_ring.blocks_done) - longint'(next_block[chan]);
  endfunction

  function automatic bit late_starter(input int chan);
    return (chan == 0) || (chan == 1) || (chan == 8) || (chan == 16);
  endfunction

  // Twenty channels of engine 0 reach the overrun lag together. Four more on the same engine
  // start about 20 blocks later and stay tracking. Channels 0 and 1 are among these, so the
  // bursts taken after the pointer wraps leave the lags of the other twenty equal.
  task automatic test_halt_many_overrun();
    localparam int Channels = 24;
    localparam int Early = 2;
    int unsigned waits[NumChannels];
    int halted_together;
    longint unsigned seen_block;
    int unsigned limit;
    int left;
    int longest;
    int longest_chan;

    // Early channels in one block
    u_ring.word_period = 704;
    wait_blocks(1);
    for (int chan = 0; chan < Channels; chan++) begin
      if (!late_starter(chan)) start_channel(chan, chan % 2, 0);
    end

    // Lag grows, since the writer outruns a round of engine 0
    u_ring.word_period = 20;
    while (bench_lag(Early) < longint'(LagOverrun) - 20) @(posedge clk);
    for (int chan = 0; chan < Channels; chan++) begin
      if (late_starter(chan)) start_channel(chan, chan % 2, 0);
    end
    while (bench_lag(Early) < longint'(LagOverrun) - 4) @(posedge clk);

    // Hold the writer until engine 0 comes round to channel 0
    @(negedge clk) u_ring.running = 1'b0;
    seen_block = next_block[0];
    limit = cycle + 4000;
    while (next_block[0] == seen_block && cycle < limit) @(posedge clk);
    if (next_block[0] == seen_block) begin
      $error("engine 0 did not come round to channel 0");
      errors++;
    end

    // Blocks in quick succession up to the overrun
    u_ring.word_period = 1;
    @(negedge clk) u_ring.running = 1'b1;
    limit = cycle + 400;
    do @(negedge clk); while (sched_rcfg.halt == '0 && cycle < limit);
    u_ring.running  = 1'b0;
    halted_together = $countones(sched_rcfg.halt);
    for (int chan = 0; chan < NumChannels; chan++) waits[chan] = free_time(chan);
    repeat (NumChannels + 8) @(posedge clk);

    // Early channels halted for overrun, late ones still tracking
    left = 0;
    longest = 0;
    longest_chan = -1;
    for (int chan = 0; chan < Channels; chan++) begin
      if (late_starter(chan)) begin
        reg_expect(chan_addr(chan, 8'h04), 32'h0000_0002, 32'hff07);
        if (halted_seen[chan]) begin
          $error("late channel %0d halted", chan);
          errors++;
        end
        left++;
        if (waits[chan] > longest) begin
          longest = waits[chan];
          longest_chan = chan;
        end
      end else begin
        reg_expect(chan_addr(chan, 8'h04), 32'h0000_0103, 32'hff07);
        if (!halted_seen[chan]) begin
          $error("early channel %0d did not halt", chan);
          errors++;
        end
      end
    end
    $display("overrun of %0d channels, channel %0d free for %0d cycles, %0d channels left",
             halted_together, longest_chan, longest, left);
    if (halted_together != Channels - left) begin
      $error("%0d channels halted in the first cycle, expected %0d", halted_together,
             Channels - left);
      errors++;
    end
    if (longest <= LatencyCycles + SlotCycles * left + 100) begin
      $error("no channel waited past the bound of the %0d channels left", left);
      errors++;
    end

    drain();
    check_quiet_lags();
  endtask

  // A time lost halts every channel, with ten on engine 0 whose next in turn has waited well
  // past 200 cycles
  task automatic test_halt_many_time_lost();
    localparam int Channels = 12;
    localparam int OnEngine0 = 10;
    bit err;
    longint unsigned block;
    longint unsigned expected;
    int longest;
    int longest_chan;

    u_ring.word_period = 40;
    wait_blocks(2);
    for (int chan = 0; chan < Channels; chan++) begin
      start_channel(chan, chan % 2, (chan < OnEngine0) ? 0 : 1);
    end
    wait_blocks(12);

    longest = 0;
    longest_chan = -1;
    for (int chan = 0; chan < OnEngine0; chan++) begin
      if (free_time(chan) > longest) begin
        longest = free_time(chan);
        longest_chan = chan;
      end
    end
    u_ring.time_lost_pulse(2'b01);
    repeat (NumChannels + 8) @(posedge clk);
    $display("time lost with channel %0d free for %0d cycles", longest_chan, longest);
    if (longest <= LatencyCycles + 100) begin
      $error("no channel waited past 200 cycles at the time lost");
      errors++;
    end

    for (int chan = 0; chan < Channels; chan++) begin
      reg_expect(chan_addr(chan, 8'h04), (chan % 2) ? 32'h0203 : 32'h0603, 32'hff07);
      if (!halted_seen[chan] || epoch.member[chan] || !irq_seen[chan]) begin
        $error("channel %0d after time lost: halt %0d member %0d irq %0d", chan, halted_seen[chan],
               epoch.member[chan], irq_seen[chan]);
        errors++;
      end
    end

    // Restart after the next block
    wait_blocks(1);
    repeat (2) @(posedge clk);
    start_channel(0, 0, 0);
    start_channel(1, 1, 0);
    wait_blocks(10);
    drain();
    check_quiet_lags();
  endtask

  task automatic test_throughput();
    logic [RegW-1:0] cycles;
    logic [RegW-1:0] busy0;
    logic [RegW-1:0] busy1;
    logic [RegW-1:0] max_lag;
    int blocks;
    real fraction0;
    real fraction1;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 80;
    u_ring.word_period = 704;
    u_ring.grant_stall_pct = 10;
    epoch_period = 40920;
    epochs_on = 1'b1;
    wait_blocks(1);
    for (int chan = 0; chan < NumChannels; chan++) start_channel(chan, chan % 2, chan % 2);
    wait_blocks(2);
    reg_write(GlobalBase + 20'h18, 32'h3);
    wait_blocks(blocks);
    reg_read(GlobalBase + 20'h00, cycles);
    reg_read(GlobalBase + 20'h04, busy0);
    reg_read(GlobalBase + 20'h08, busy1);
    reg_read(GlobalBase + 20'h14, max_lag);
    fraction0 = real'(busy0) / real'(cycles);
    fraction1 = real'(busy1) / real'(cycles);
    $display("throughput: %0d channels, %0d cycles, engine busy %0.3f and %0.3f, max lag %0d",
             NumChannels, cycles, fraction0, fraction1, max_lag);
    if (fraction0 > 0.70 || fraction1 > 0.70) begin
      $error("engine busy above 70%%");
      errors++;
    end
    if (max_lag > 3) begin
      $error("lag reached %0d blocks under full load", max_lag);
      errors++;
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (halted_seen[chan]) begin
        $error("channel %0d halted under full load", chan);
        errors++;
      end
    end
    drain();
  endtask

  task automatic test_reset();
    logic [RegW-1:0] data;
    u_ring.word_period = 60;
    wait_blocks(2);
    for (int chan = 0; chan < 6; chan++) start_channel(chan, chan % 2, chan % 2);
    wait_blocks(12);
    // Reset lands while bursts are in flight and commits are pending
    commit(0, 1'b0, 1, SIG_BPSK10, 16'd5000);
    reg_write(chan_addr(1, 8'he0), 32'h1ff);
    commit(1, 1'b1, 0, SIG_BOC11, 16'd6000);
    wait (burst0.busy && burst1.busy);
    rst_n <= 1'b0;
    idle_inputs();
    repeat (5) @(posedge clk);
    reset_models();
    rst_n <= 1'b1;
    u_ring.running = 1'b1;
    // Access in the first cycle after reset
    reg_read(chan_addr(0, 8'h04), data);
    if (data != 32'h0) begin
      $error("STATUS after reset %h", data);
      errors++;
    end
    reg_expect(chan_addr(0, 8'h14), 32'd16384);
    reg_expect(chan_addr(0, 8'h10), 32'h0);
    for (int offset = 'he0; offset < 'h100; offset += 4) begin
      if (offset != 'he4) begin
        reg_expect(chan_addr(1, 8'(offset)), (offset == 'he0) ? 32'h4 : 32'h0);
      end
    end
    if (bank.lock != '0 || u_rcfg.slot_busy_q != '0) begin
      $error("locks or guard slots survive the reset");
      errors++;
    end
    reg_expect(GlobalBase + 20'h14, 32'h0);
    if (epoch.member != '0 || bank.active != '0) begin
      $error("membership or banks not cleared by reset");
      errors++;
    end
    wait_blocks(2);
    for (int chan = 0; chan < 4; chan++) start_channel(chan, chan % 2, chan % 2);
    wait_blocks(12);
    drain();
    check_quiet_lags();
  endtask

  task automatic test_regs();
    logic [RegW-1:0] data;
    logic err;
    // First cycle after reset
    reg_expect(chan_addr(5, 8'h14), 32'd16384);
    check_reset_counters();
    reg_expect(chan_addr(5, 8'h04), 32'h0);
    reg_expect(chan_addr(5, 8'h08), 32'h0);
    reg_expect(chan_addr(5, 8'h0c), 32'h0);
    reg_expect(chan_addr(5, 8'h18), 32'h0);
    reg_read(chan_addr(5, 8'h00), data, 1'b1);
    // Commits of an idle channel
    reg_write(chan_addr(5, 8'h00), 32'h2, 1'b1);
    reg_write(chan_addr(5, 8'h00), 32'h4, 1'b1);
    reg_write(chan_addr(5, 8'h08), 32'h1, 1'b1);
    reg_write(chan_addr(5, 8'h18), 32'h1, 1'b1);
    reg_write(chan_addr(5, 8'h1c), 32'h1, 1'b1);
    reg_write(chan_addr(5, 8'h14), 32'd3276, 1'b1);
    reg_write(chan_addr(5, 8'h14), 32'd32769, 1'b1);
    reg_write(chan_addr(5, 8'h14), 32'd3277);
    reg_expect(chan_addr(5, 8'h14), 32'd3277);
    reg_write(chan_addr(5, 8'h14), 32'd32768);
    reg_expect(chan_addr(5, 8'h14), 32'd32768);
    reg_write(chan_addr(5, 8'h10), 32'hc, 1'b1);
    reg_write(chan_addr(5, 8'h10), 32'h7);
    reg_expect(chan_addr(5, 8'h10), 32'h7);
    // Byte strobes: only byte 1 of SPACING changes
    reg_access(1'b1, chan_addr(5, 8'h14), 32'h0000_4011, 4'b0010, data, err);
    if (err) begin
      $error("strobed SPACING write refused");
      errors++;
    end
    reg_expect(chan_addr(5, 8'h14), 32'h0000_4000);
    reg_read(chan_addr(5, 8'h20), data, 1'b1);
    reg_read(chan_addr(5, 8'h06), data, 1'b1);
    reg_read(GlobalBase + 20'h1c, data, 1'b1);
    reg_read(GlobalBase + 20'h18, data, 1'b1);
    reg_write(GlobalBase + 20'h00, 32'h0, 1'b1);
    reg_read(20'h10000 + 20'h100 * NumChannels, data, 1'b1);
    // Counters: a read of CYCLES captures the others
    reg_write(GlobalBase + 20'h18, 32'h1);
    reg_read(GlobalBase + 20'h00, data);
    if (data == 0 || data > 20) begin
      $error("CYCLES %0d after a clear", data);
      errors++;
    end
    reg_expect(GlobalBase + 20'h04, 32'h0);
    reg_expect(GlobalBase + 20'h0c, 32'h0);
    // Stop of an idle channel has no effect
    reg_write(chan_addr(5, 8'h00), 32'h1);
    reg_expect(chan_addr(5, 8'h04), 32'h0);

    // A start stamp alone flips no bank, and its release drops the start as a halt
    wait_blocks(2);
    begin
      bit stamp_err;
      longint unsigned block;
      longint unsigned expected;
      stamp(STAMP_START, 0, stamp_err, block, expected);
      if (stamp_err) begin
        $error("start stamp of channel 0 refused");
        errors++;
      end
      reg_expect(chan_addr(0, 8'h08), RegW'(block));
      reg_expect(chan_addr(0, 8'h0c), RegW'(block >> 32));
      repeat (8) @(posedge clk);
      if (bank.active[0] !== 1'b0) begin
        $error("channel 0 bank flipped without a start write");
        errors++;
      end
      release_chan(0);
      repeat (8) @(posedge clk);
      if (!halted_seen[0] || bank.active[0] !== 1'b0) begin
        $error("dropped start of channel 0: halt %0d, bank %0d", halted_seen[0], bank.active[0]);
        errors++;
      end
    end
  endtask

  // Counters before any clear, in their reset state
  task automatic check_reset_counters();
    logic [RegW-1:0] data;
    reg_read(GlobalBase + 20'h00, data);
    for (int offset = 'h04; offset <= 'h14; offset += 4) begin
      reg_expect(GlobalBase + ApbAddrW'(offset), 32'h0);
    end
  endtask

  initial begin
    string name;
    int seed;
    if (!$value$plusargs("test=%s", name)) name = "basic";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    idle_inputs();
    reset_models();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    u_ring.running = 1'b1;
    $display("chan_sched test %s, %0d channels", name, NumChannels);
    case (name)
      "basic": test_basic();
      "overrun": test_overrun();
      "time_lost": test_time_lost();
      "throughput": test_throughput();
      "reset": test_reset();
      "regs": test_regs();
      "commit": test_commit();
      "commit_len": test_commit_len();
      "commit_refuse": test_commit_refuse();
      "commit_halt": test_commit_halt();
      "guard": test_guard();
      "guard_snap_fail": test_guard_snap_fail();
      "band_lost_commit": test_band_lost_commit();
      "band_lost_guard": test_band_lost_guard();
      "band_lost_prefetch": test_band_lost_prefetch();
      "commit_bit_start_ahead": test_commit_bit_start_ahead();
      "rcfg_regs": test_rcfg_regs();
      "halt_switch": test_halt_switch();
      "halt_switch_overrun": test_halt_switch_overrun();
      "halt_rollback": test_halt_rollback();
      "halt_guard_snap": test_halt_guard_snap();
      "halt_rollback_start": test_halt_rollback_start();
      "halt_many_overrun": test_halt_many_overrun();
      "halt_many_time_lost": test_halt_many_time_lost();
      default: begin
        $error("unknown test %s", name);
        errors++;
      end
    endcase
    repeat (10) @(posedge clk);
    errors += dut.u_checker.failures;
    errors += u_rcfg.u_checker.failures;
    check_commits_ended();
    $display("%0d bursts and %0d latches checked, %0d errors, %0d cycles", bursts_seen,
             latches_seen, errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

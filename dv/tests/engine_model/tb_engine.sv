// Correlator engine fed by the code generator, against the transaction model's events and write-backs
module tb_engine;
  import lfg_pkg::*;

  localparam int unsigned MaxBursts = 1024;
  localparam int unsigned RspLimit = 32;
  localparam int unsigned SwitchRspLimit = 80;
  localparam int unsigned IdleLimit = 4;
  localparam int unsigned StallLimit = 5000;
  localparam int unsigned ResetDelay = 20;
  localparam int unsigned ResetCycles = 5;

  typedef struct {
    burst_desc_t    desc;
    burst_samples_t samples;
    logic [WinOffW-1:0] advance;
  } burst_in_t;

  typedef struct {
    int index;
    int sample;
    evt_t evt;
  } expected_evt_t;

  typedef struct {chip_window_t window;} expected_window_t;

  typedef struct {burst_wb_t wb;} expected_wb_t;

  typedef struct {
    evt_t evt;
    int   cycle;
  } seen_evt_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   checks = 0;

  always #1.111 clk = ~clk;

  lfg_chip_if chip0 ();
  lfg_chip_if chip1 ();
  lfg_seek_if seek ();
  lfg_bank_if bank ();
  lfg_reg_if reg_bus ();
  lfg_burst_if burst ();
  lfg_evt_if evt ();

  lfg_tb_code_gen_host u_code_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .chip0  (chip0),
      .chip1  (chip1),
      .seek   (seek),
      .bank   (bank),
      .reg_bus(reg_bus)
  );

  lfg_corr_engine #(
      .EngineId(0)
  ) u_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .burst(burst.engine),
      .evt  (evt.engine)
  );

  burst_in_t bursts[$];
  expected_window_t windows[$];
  expected_evt_t events[$];
  expected_wb_t writebacks[$];
  burst_in_t desc_queue[$];
  seen_evt_t seen_events[$];
  int cycle = 0;
  int first_busy[$];
  int timing_checks = 0;
  int reset_burst = -1;
  int resets_done = 0;
  // desc_ready is registered and may still be high in the first cycle of a reset
  int reset_cycles = 0;
  bit reset_requested = 1'b0;
  bit reset_now = 1'b0;
  bit after_reset = 1'b0;
  int wb_seen = 0;
  int events_seen = 0;
  int busy_cycles = 0;
  int idle_run = 0;
  bit waiting_next = 1'b0;
  int gaps_measured = 0;
  int longest_gap = 0;
  int stall = 0;

  // Model files
  function automatic logic [NumSums-1:0][AccW-1:0] next_acc(int fd, string what);
    logic [NumSums-1:0][AccW-1:0] acc;
    for (int k = 0; k < NumSums; k++) acc[k] = u_code_gen.next_hex(fd, what);
    return acc;
  endfunction

  task automatic load_files();
    int fd;
    logic [31:0] index;
    burst_in_t item;
    expected_window_t window;
    expected_wb_t wb;
    expected_evt_t expected;
    string kind;

    fd = $fopen("bursts.txt", "r");
    if (fd == 0) $fatal(1, "cannot open bursts.txt");
    while ($fscanf(
        fd, "%h", index
    ) == 1) begin
      item = '{default: '0};
      item.desc.chan = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.bank = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.block = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.st.car_cycles = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.st.car_phase = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.st.code_frac = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.st.code = u_code_gen.next_code_state(fd, "bursts.txt");
      item.desc.st.acc = next_acc(fd, "bursts.txt");
      item.desc.st.next_epoch = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.st.partial = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.words.car_fw = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.words.code_fw = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.spacing = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.boc = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.latch = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.latch_off = u_code_gen.next_hex(fd, "bursts.txt");
      item.advance = u_code_gen.next_hex(fd, "bursts.txt");
      for (int k = 0; k < WordsPerBlock; k++)
      item.samples[k] = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.sw.valid = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.sw.bank = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.sw.period = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.sw.sec = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.sw_rate = rate_change_e'(2'(u_code_gen.next_hex(fd, "bursts.txt")));
      item.desc.sw_spacing = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.sw_boc = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.sw_code_fw = u_code_gen.next_hex(fd, "bursts.txt");
      item.desc.two_bit = u_code_gen.next_hex(fd, "bursts.txt");
      if (index != bursts.size()) $fatal(1, "bursts.txt: burst %0d out of order", index);
      bursts.push_back(item);
    end
    $fclose(fd);

    fd = $fopen("windows.txt", "r");
    if (fd == 0) $fatal(1, "cannot open windows.txt");
    while ($fscanf(
        fd, "%h", index
    ) == 1) begin
      window.window.chips = u_code_gen.next_hex(fd, "windows.txt");
      window.window.wrap = u_code_gen.next_hex(fd, "windows.txt");
      window.window.wrap_off = u_code_gen.next_hex(fd, "windows.txt");
      window.window.next = u_code_gen.next_code_state(fd, "windows.txt");
      window.window.switched = u_code_gen.next_hex(fd, "windows.txt");
      window.window.old_next = u_code_gen.next_hex(fd, "windows.txt");
      window.window.new_prev = u_code_gen.next_hex(fd, "windows.txt");
      window.window.advance = u_code_gen.next_hex(fd, "windows.txt");
      window.window.sw_sample = u_code_gen.next_hex(fd, "windows.txt");
      windows.push_back(window);
    end
    $fclose(fd);

    fd = $fopen("events.txt", "r");
    if (fd == 0) $fatal(1, "cannot open events.txt");
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      expected.index = u_code_gen.next_hex(fd, "events.txt");
      expected.sample = u_code_gen.next_hex(fd, "events.txt");
      expected.evt = '0;
      expected.evt.chan = u_code_gen.next_hex(fd, "events.txt");
      expected.evt.bank = u_code_gen.next_hex(fd, "events.txt");
      if (kind == "D") begin
        dump_evt_t dump;
        expected.evt.kind = EVT_DUMP;
        dump.period = u_code_gen.next_hex(fd, "events.txt");
        dump.partial = u_code_gen.next_hex(fd, "events.txt");
        dump.sums = next_acc(fd, "events.txt");
        dump.sw = u_code_gen.next_hex(fd, "events.txt");
        dump.rate = rate_change_e'(2'(u_code_gen.next_hex(fd, "events.txt")));
        dump.two_bit = u_code_gen.next_hex(fd, "events.txt");
        expected.evt.p.dump = dump;
      end else begin
        latch_evt_t latch;
        expected.evt.kind = EVT_LATCH;
        latch = '0;
        latch.core.epoch = u_code_gen.next_hex(fd, "events.txt");
        latch.core.car_cycles = u_code_gen.next_hex(fd, "events.txt");
        latch.core.car_phase = u_code_gen.next_hex(fd, "events.txt");
        latch.core.code_period = u_code_gen.next_hex(fd, "events.txt");
        latch.core.chip = u_code_gen.next_hex(fd, "events.txt");
        latch.core.code_frac = u_code_gen.next_hex(fd, "events.txt");
        latch.core.car_fw = u_code_gen.next_hex(fd, "events.txt");
        latch.core.code_fw = u_code_gen.next_hex(fd, "events.txt");
        expected.evt.p.latch = latch;
      end
      events.push_back(expected);
    end
    $fclose(fd);

    fd = $fopen("writebacks.txt", "r");
    if (fd == 0) $fatal(1, "cannot open writebacks.txt");
    while ($fscanf(
        fd, "%h", index
    ) == 1) begin
      wb = '{default: '0};
      wb.wb.chan = u_code_gen.next_hex(fd, "writebacks.txt");
      wb.wb.events = u_code_gen.next_hex(fd, "writebacks.txt");
      wb.wb.st.car_cycles = u_code_gen.next_hex(fd, "writebacks.txt");
      wb.wb.st.car_phase = u_code_gen.next_hex(fd, "writebacks.txt");
      wb.wb.st.code_frac = u_code_gen.next_hex(fd, "writebacks.txt");
      wb.wb.st.code = u_code_gen.next_code_state(fd, "writebacks.txt");
      wb.wb.st.acc = next_acc(fd, "writebacks.txt");
      wb.wb.st.next_epoch = u_code_gen.next_hex(fd, "writebacks.txt");
      wb.wb.st.partial = u_code_gen.next_hex(fd, "writebacks.txt");
      wb.wb.sw_dump = u_code_gen.next_hex(fd, "writebacks.txt");
      writebacks.push_back(wb);
    end
    $fclose(fd);

    if (bursts.size() == 0 || windows.size() != bursts.size() || writebacks.size() != bursts.size())
      $fatal(
          1,
          "model files disagree: %0d bursts, %0d windows, %0d write-backs",
          bursts.size(),
          windows.size(),
          writebacks.size()
      );
  endtask

  // Comparisons
  function automatic void mismatch(int index, string field, logic [255:0] expected,
                                   logic [255:0] seen);
    $error("burst %0d %s: expected %0h, seen %0h", index, field, expected, seen);
    errors++;
  endfunction

  function automatic void compare_code(int index, string what, code_state_t expected,
                                       code_state_t seen);
    if (expected.period !== seen.period)
      mismatch(index, {what, ".period"}, expected.period, seen.period);
    if (expected.chip !== seen.chip) mismatch(index, {what, ".chip"}, expected.chip, seen.chip);
    if (expected.sec !== seen.sec) mismatch(index, {what, ".sec"}, expected.sec, seen.sec);
    if (expected.lfsr_a !== seen.lfsr_a)
      mismatch(index, {what, ".lfsr_a"}, expected.lfsr_a, seen.lfsr_a);
    if (expected.lfsr_b !== seen.lfsr_b)
      mismatch(index, {what, ".lfsr_b"}, expected.lfsr_b, seen.lfsr_b);
    if (expected.count_a !== seen.count_a)
      mismatch(index, {what, ".count_a"}, expected.count_a, seen.count_a);
    if (expected.count_b !== seen.count_b)
      mismatch(index, {what, ".count_b"}, expected.count_b, seen.count_b);
  endfunction

  function automatic void compare_event(expected_evt_t expected, evt_t seen);
    int index = expected.index;
    checks++;
    if (seen.kind !== expected.evt.kind) begin
      mismatch(index, "event kind", expected.evt.kind, seen.kind);
      return;
    end
    if (seen.chan !== expected.evt.chan)
      mismatch(index, "event chan", expected.evt.chan, seen.chan);
    if (seen.bank !== expected.evt.bank)
      mismatch(index, "event bank", expected.evt.bank, seen.bank);
    if (expected.evt.kind == EVT_DUMP) begin
      if (seen.p.dump.period !== expected.evt.p.dump.period)
        mismatch(index, "dump period", expected.evt.p.dump.period, seen.p.dump.period);
      if (seen.p.dump.partial !== expected.evt.p.dump.partial)
        mismatch(index, "dump partial", expected.evt.p.dump.partial, seen.p.dump.partial);
      if (seen.p.dump.sw !== expected.evt.p.dump.sw)
        mismatch(index, "dump sw", expected.evt.p.dump.sw, seen.p.dump.sw);
      if (seen.p.dump.rate !== expected.evt.p.dump.rate)
        mismatch(index, "dump rate", expected.evt.p.dump.rate, seen.p.dump.rate);
      if (seen.p.dump.two_bit !== expected.evt.p.dump.two_bit)
        mismatch(index, "dump two_bit", expected.evt.p.dump.two_bit, seen.p.dump.two_bit);
      for (int k = 0; k < NumSums; k++)
      if (seen.p.dump.sums[k] !== expected.evt.p.dump.sums[k])
        mismatch(index, $sformatf("dump sum %0d", k), expected.evt.p.dump.sums[k],
                 seen.p.dump.sums[k]);
    end else begin
      latch_core_t want = expected.evt.p.latch.core;
      latch_core_t got = seen.p.latch.core;
      if (got.epoch !== want.epoch) mismatch(index, "latch epoch", want.epoch, got.epoch);
      if (got.car_cycles !== want.car_cycles)
        mismatch(index, "latch car_cycles", want.car_cycles, got.car_cycles);
      if (got.car_phase !== want.car_phase)
        mismatch(index, "latch car_phase", want.car_phase, got.car_phase);
      if (got.code_period !== want.code_period)
        mismatch(index, "latch code_period", want.code_period, got.code_period);
      if (got.chip !== want.chip) mismatch(index, "latch chip", want.chip, got.chip);
      if (got.code_frac !== want.code_frac)
        mismatch(index, "latch code_frac", want.code_frac, got.code_frac);
      if (got.car_fw !== want.car_fw) mismatch(index, "latch car_fw", want.car_fw, got.car_fw);
      if (got.code_fw !== want.code_fw) mismatch(index, "latch code_fw", want.code_fw, got.code_fw);
    end
  endfunction

  function automatic void compare_wb(int index, expected_wb_t expected, burst_wb_t seen);
    checks++;
    if (seen.chan !== expected.wb.chan) mismatch(index, "wb chan", expected.wb.chan, seen.chan);
    if (seen.events !== expected.wb.events)
      mismatch(index, "wb events", expected.wb.events, seen.events);
    if (seen.st.car_cycles !== expected.wb.st.car_cycles)
      mismatch(index, "wb car_cycles", expected.wb.st.car_cycles, seen.st.car_cycles);
    if (seen.st.car_phase !== expected.wb.st.car_phase)
      mismatch(index, "wb car_phase", expected.wb.st.car_phase, seen.st.car_phase);
    if (seen.st.code_frac !== expected.wb.st.code_frac)
      mismatch(index, "wb code_frac", expected.wb.st.code_frac, seen.st.code_frac);
    compare_code(index, "wb code", expected.wb.st.code, seen.st.code);
    for (int k = 0; k < NumSums; k++)
    if (seen.st.acc[k] !== expected.wb.st.acc[k])
      mismatch(index, $sformatf("wb acc %0d", k), expected.wb.st.acc[k], seen.st.acc[k]);
    if (seen.st.next_epoch !== expected.wb.st.next_epoch)
      mismatch(index, "wb next_epoch", expected.wb.st.next_epoch, seen.st.next_epoch);
    if (seen.st.partial !== expected.wb.st.partial)
      mismatch(index, "wb partial", expected.wb.st.partial, seen.st.partial);
    if (seen.sw_dump !== expected.wb.sw_dump)
      mismatch(index, "wb sw_dump", expected.wb.sw_dump, seen.sw_dump);
  endfunction

  // Scheduler stand-in: fetch each burst's window, then queue the descriptor
  task automatic prefetch(int first);
    for (int index = first; index < bursts.size(); index++) begin
      chip_req_t req;
      int waited = 0;
      while (desc_queue.size() >= 2) @(posedge clk);
      req = '0;
      req.chan = bursts[index].desc.chan;
      req.bank = bursts[index].desc.bank;
      req.base = bursts[index].desc.st.code;
      req.advance = bursts[index].advance;
      req.sw = bursts[index].desc.sw;
      req.sw_rate = bursts[index].desc.sw_rate;
      req.code_frac = bursts[index].desc.st.code_frac;
      req.code_fw = bursts[index].desc.words.code_fw;
      req.sw_code_fw = bursts[index].desc.sw_code_fw;
      chip0.req_valid <= 1'b1;
      chip0.req <= req;
      do @(posedge clk); while (!chip0.req_ready);
      chip0.req_valid <= 1'b0;
      do begin
        @(posedge clk);
        waited++;
      end while (!chip0.rsp_valid && waited <= SwitchRspLimit + 1);
      checks++;
      if (!chip0.rsp_valid || (!req.sw.valid && waited > RspLimit + 1)) begin
        $error("burst %0d: no chip window within %0d cycles", index, RspLimit);
        errors++;
      end else begin
        burst_in_t item = bursts[index];
        expected_window_t want = windows[index];
        if (chip0.rsp.chips !== want.window.chips)
          mismatch(index, "window chips", want.window.chips, chip0.rsp.chips);
        if (chip0.rsp.wrap !== want.window.wrap)
          mismatch(index, "window wrap", want.window.wrap, chip0.rsp.wrap);
        else if (chip0.rsp.wrap_off !== want.window.wrap_off)
          mismatch(index, "window wrap_off", want.window.wrap_off, chip0.rsp.wrap_off);
        compare_code(index, "window next", want.window.next, chip0.rsp.next);
        if (chip0.rsp.switched !== want.window.switched)
          mismatch(index, "window switched", want.window.switched, chip0.rsp.switched);
        if (want.window.switched && chip0.rsp.old_next !== want.window.old_next)
          mismatch(index, "window old_next", want.window.old_next, chip0.rsp.old_next);
        if (want.window.switched && chip0.rsp.new_prev !== want.window.new_prev)
          mismatch(index, "window new_prev", want.window.new_prev, chip0.rsp.new_prev);
        if (chip0.rsp.advance !== want.window.advance)
          mismatch(index, "window advance", want.window.advance, chip0.rsp.advance);
        if (chip0.rsp.sw_sample !== want.window.sw_sample)
          mismatch(index, "window sw_sample", want.window.sw_sample, chip0.rsp.sw_sample);
        item.desc.window = chip0.rsp;
        desc_queue.push_back(item);
      end
    end
  endtask

  // Descriptor handshake, kept valid whenever one is queued
  always @(posedge clk) begin
    if (burst.desc_valid && burst.desc_ready) void'(desc_queue.pop_front());
    if (desc_queue.size() != 0) begin
      burst.desc_valid <= 1'b1;
      burst.desc <= desc_queue[0].desc;
      burst.samples <= desc_queue[0].samples;
    end else begin
      burst.desc_valid <= 1'b0;
    end
  end

  // Busy and the gap between back-to-back bursts. A gap counts when the next descriptor was already
  // accepted or offered while the previous burst was still busy.
  int accepted = 0;
  int started = 0;
  bit busy_before = 1'b0;

  // Event and write-back checks. Events are matched per burst, using the count in the write-back, so
  // that one missing or extra event does not shift every later comparison. Cycles count from the
  // burst's first busy cycle T0: an event for sample n at T0 + n / 8 + 7 (one later for the second of
  // a group), the write-back at T0 + 72.
  localparam int unsigned EventLatency = 7;
  localparam int unsigned WbLatency = 72;

  function automatic string kinds(evt_t list[$]);
    string text = "";
    foreach (list[k]) text = {text, list[k].kind == EVT_DUMP ? "D" : "L"};
    return text.len() == 0 ? "none" : text;
  endfunction

  function automatic void check_timing(int index, string what, int expected, int seen);
    timing_checks++;
    if (seen != expected) begin
      $error("burst %0d %s: expected cycle T0 + %0d, seen T0 + %0d", index, what, expected, seen);
      errors++;
    end
  endfunction

  function automatic void check_burst_events(int index, int claimed, int wb_cycle);
    seen_evt_t seen[$];
    evt_t seen_kinds[$];
    evt_t want_kinds[$];
    expected_evt_t want[$];
    int start = (index < first_busy.size()) ? first_busy[index] : -1;
    while (events.size() != 0 && events[0].index == index) begin
      want.push_back(events[0]);
      want_kinds.push_back(events[0].evt);
      void'(events.pop_front());
    end
    if (seen_events.size() < claimed) begin
      $error("burst %0d: write-back counts %0d events, %0d seen", index, claimed,
             seen_events.size());
      errors++;
      claimed = seen_events.size();
    end
    repeat (claimed) begin
      seen.push_back(seen_events[0]);
      seen_kinds.push_back(seen_events[0].evt);
      void'(seen_events.pop_front());
    end
    if (kinds(seen_kinds) != kinds(want_kinds)) begin
      $error("burst %0d events: expected %s, seen %s", index, kinds(want_kinds), kinds(seen_kinds));
      errors++;
    end
    if (start < 0) begin
      $error("burst %0d: write-back before the burst was busy", index);
      errors++;
      return;
    end
    check_timing(index, "write-back", WbLatency, wb_cycle - start);
    for (int k = 0; k < seen.size() && k < want.size(); k++) begin
      int latency = want[k].sample / SamplesPerCycle + EventLatency;
      if (k == 1 && want[0].sample / SamplesPerCycle == want[1].sample / SamplesPerCycle) latency++;
      if (seen[k].evt.kind == want[k].evt.kind) begin
        compare_event(want[k], seen[k].evt);
        check_timing(index, want[k].evt.kind == EVT_DUMP ? "dump" : "latch", latency,
                     seen[k].cycle - start);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n && (evt.valid || burst.wb_valid || (burst.desc_ready && reset_cycles > 0))
        && resets_done > 0) begin
      $error("event, write-back or desc_ready during reset");
      errors++;
    end
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    if (rst_n && after_reset) begin
      if (burst.desc_valid && burst.desc_ready) after_reset = 1'b0;
      else if (evt.valid || burst.wb_valid) begin
        $error("event or write-back of a burst dropped by the reset");
        errors++;
      end
    end
    if (rst_n) begin
      cycle++;
      if (burst.desc_valid && burst.desc_ready) accepted++;
      if (burst.busy) begin
        if (busy_cycles % GroupsPerBurst == 0) first_busy.push_back(cycle);
        busy_cycles++;
        if (!busy_before) begin
          started++;
          if (waiting_next) begin
            gaps_measured++;
            if (idle_run > longest_gap) longest_gap = idle_run;
            if (idle_run > IdleLimit) begin
              $error("%0d idle cycles between back-to-back bursts, limit %0d", idle_run, IdleLimit);
              errors++;
            end
          end
        end
        idle_run = 0;
        waiting_next = burst.desc_valid || accepted > started;
      end else begin
        idle_run++;
      end
      busy_before = burst.busy;
      if (evt.valid) begin
        seen_events.push_back('{evt: evt.evt, cycle: cycle});
        events_seen++;
      end
      if (burst.wb_valid) begin
        if (wb_seen >= writebacks.size()) begin
          $error("write-back beyond the last burst");
          errors++;
        end else begin
          compare_wb(wb_seen, writebacks[wb_seen], burst.wb);
          check_burst_events(wb_seen, burst.wb.events, cycle);
        end
        wb_seen++;
      end
    end
  end

  // Core reset in mid-burst: both slots and the burst in flight are dropped, nothing of them may
  // appear afterwards, and the dropped bursts are replayed from the one that was running.
  task automatic core_reset();
    $display("core reset during burst %0d", wb_seen);
    rst_n <= 1'b0;
    chip0.req_valid <= 1'b0;
    reg_bus.req <= 1'b0;
    desc_queue.delete();
    repeat (ResetCycles) @(posedge clk);
    seen_events.delete();
    while (first_busy.size() > wb_seen) void'(first_busy.pop_back());
    busy_cycles = GroupsPerBurst * wb_seen;
    accepted = wb_seen;
    started = wb_seen;
    waiting_next = 1'b0;
    idle_run = 0;
    bank.active <= '0;
    rst_n <= 1'b1;
    after_reset = 1'b1;
    resets_done++;
    reset_burst = -1;
    @(posedge clk);
    if (burst.desc_ready !== 1'b0) begin
      $error("desc_ready high in the first cycle after reset");
      errors++;
    end
  endtask

  initial begin
    u_code_gen.idle();
    burst.desc_valid = 1'b0;
    burst.desc = '0;
    burst.samples = '0;
    load_files();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    u_code_gen.run_setup("setup.txt");
    reset_requested = $value$plusargs("reset_burst=%d", reset_burst);
    if (!reset_requested) reset_burst = -1;
    forever begin
      reset_now = 1'b0;
      fork
        begin : traffic
          fork
            begin
              prefetch(wb_seen);
              forever @(posedge clk);
            end
            begin
              int last = wb_seen;
              while (wb_seen < bursts.size() && stall < StallLimit) begin
                @(posedge clk);
                stall = (wb_seen == last) ? stall + 1 : 0;
                last  = wb_seen;
              end
            end
            begin
              wait (reset_burst >= 0 && wb_seen == reset_burst && burst.busy);
              repeat (ResetDelay) @(posedge clk);
              reset_now = 1'b1;
            end
          join_any
          disable fork;
        end
      join
      if (!reset_now) break;
      core_reset();
      u_code_gen.run_setup("setup.txt");
    end
    repeat (20) @(posedge clk);
    if (stall >= StallLimit) begin
      $error("no write-back for %0d cycles after burst %0d", StallLimit, wb_seen);
      errors++;
    end
    if (events.size() != 0) begin
      $error("%0d expected events never seen, first of burst %0d", events.size(), events[0].index);
      errors++;
    end
    if (seen_events.size() != 0) begin
      $error("%0d events not counted by any write-back", seen_events.size());
      errors++;
    end
    if (busy_cycles != GroupsPerBurst * bursts.size()) begin
      $error("busy for %0d cycles, expected %0d", busy_cycles, GroupsPerBurst * bursts.size());
      errors++;
    end
    $display("back-to-back gaps measured %0d, longest %0d idle cycles, %0d timing checks",
             gaps_measured, longest_gap, timing_checks);
    if (reset_requested && resets_done == 0) begin
      $error("the requested reset never happened");
      errors++;
    end
    errors += u_code_gen.errors;
    $display("engine_model: %0d bursts, %0d events, %0d write-backs, %0d checks, %0d errors",
             bursts.size(), events_seen, wb_seen, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $error("%0d mismatches", errors);
    end
    $finish;
  end
endmodule

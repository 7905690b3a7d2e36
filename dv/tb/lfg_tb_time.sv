// Time unit testbench with both clocks, a tick counter model and an epoch fix source
//
// The testbench plays the sample input's tick counter and the measurement
// unit's fix pulses. Expected pulse ticks and widths, late reports and input
// stamps come from its own register mirror and 48-bit arithmetic. To reach
// 1 Hz epochs in a short run the tick counter can jump ahead, but never past
// an expected target or input edge. The scenario is picked with +TEST=<name>.
`timescale 1ns / 1ps
module lfg_tb_time;
  import lfg_pkg::*;

  localparam longint unsigned TickMask = (64'd1 << TickW) - 1;
  localparam int unsigned Period1k = 40_920;
  localparam int unsigned Period1Hz = 40_920_000;
  localparam int unsigned TenMs = 409_200;
  localparam int unsigned FixLag = 70;
  localparam int unsigned SafeLead = 40;
  localparam int unsigned JumpGuard = 64;
  localparam int unsigned CoreResetCycles = 400;
  localparam int unsigned SampleResetCycles = 8;

  localparam logic [ApbAddrW-1:0] RegCtrl = 'h500;
  localparam logic [ApbAddrW-1:0] RegOffset = 'h504;
  localparam logic [ApbAddrW-1:0] RegWidth = 'h508;
  localparam logic [ApbAddrW-1:0] RegEvery = 'h50c;
  localparam logic [ApbAddrW-1:0] RegIndex = 'h510;
  localparam logic [ApbAddrW-1:0] RegStatus = 'h514;
  localparam logic [ApbAddrW-1:0] RegTargetLo = 'h518;
  localparam logic [ApbAddrW-1:0] RegTargetHi = 'h51c;
  localparam logic [ApbAddrW-1:0] RegInLo = 'h520;
  localparam logic [ApbAddrW-1:0] RegInHi = 'h524;
  localparam logic [ApbAddrW-1:0] RegInCount = 'h528;
  localparam logic [ApbAddrW-1:0] RegOutCount = 'h52c;

  localparam int unsigned StatusArmed = 0;
  localparam int unsigned StatusWaiting = 1;
  localparam int unsigned StatusQueued = 2;
  localparam int unsigned StatusStopped = 3;
  localparam int unsigned CauseShift = 4;
  localparam int unsigned CausePassed = 1;
  localparam int unsigned CauseFull = 2;

  logic              clk;
  logic              smp_clk;
  logic              rst_n;
  logic              smp_rst_raw;
  logic              smp_run;
  logic [ TickW-1:0] tick;
  logic              pps_in;
  logic              pps_out;
  logic              fix_valid;
  logic [EpochW-1:0] fix_index;
  logic [ TickW-1:0] fix_tick;
  logic [      31:0] time_irq_set;

  lfg_ring_status_if status ();
  lfg_reg_if reg_bus ();

  lfg_time dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_clk        (smp_clk),
      .smp_rst_n      (smp_rst_raw),
      .smp_tick       (tick),
      .pps_in         (pps_in),
      .pps_out        (pps_out),
      .status         (status),
      .epoch_fix_valid(fix_valid),
      .epoch_fix_index(fix_index),
      .epoch_fix_tick (fix_tick),
      .reg_bus        (reg_bus),
      .time_irq_set   (time_irq_set)
  );

  lfg_tb_reg_master u_master (
      .clk(clk),
      .bus(reg_bus)
  );

  lfg_tb_watchdog u_watchdog (.clk(clk));

  string       test_name;
  int unsigned errors = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Clocks, 450 MHz and 40.92 MHz. The sample clock can be stopped low.
  initial clk = 1'b0;
  always #1.111 clk = !clk;

  initial begin
    smp_clk = 1'b0;
    smp_run = 1'b1;
  end

  always begin
    #12.219;
    if (smp_run || smp_clk) begin
      smp_clk = !smp_clk;
    end
  end

  // Unused ring writer outputs
  assign status.time_valid = 1'b1;
  assign status.word_done  = 1'b0;
  assign status.blk_done   = 1'b0;
  assign status.blk_num    = '0;
  assign status.blk_slot   = '0;
  assign status.wr_tick    = '0;
  assign status.band_lost  = '0;

  // Tick counter as the sample input keeps it, behind its own reset synchronizer
  logic            smp_meta;
  logic            smp_sync;
  longint unsigned jump = 0;
  bit              jump_enable = 1'b0;

  always @(posedge smp_clk) begin
    smp_meta <= smp_rst_raw;
    smp_sync <= smp_meta;
    if (!smp_sync) begin
      tick <= '0;
    end else begin
      tick <= TickW'(tick + 1 + jump);
      jump = 0;
    end
  end

  function automatic longint signed tick_diff(input longint unsigned a, input longint unsigned b);
    longint unsigned diff;
    diff = (a - b) & TickMask;
    return (diff >> (TickW - 1)) ? longint'(diff) - longint'(64'd1 << TickW) : longint'(diff);
  endfunction

  // Register mirror and expected pulses
  typedef struct {
    longint unsigned tick;
    int unsigned     width;
  } pulse_t;

  bit              m_out_en;
  int signed       m_offset;
  int unsigned     m_width;
  int unsigned     m_every;
  int unsigned     m_index;
  longint unsigned m_target;
  int unsigned     m_cause;
  pulse_t          expect_q          [$];
  int unsigned     expect_late = 0;
  int unsigned     expect_fired = 0;
  int unsigned     expect_stamps = 0;
  longint unsigned last_stamp;

  task automatic mirror_reset();
    m_out_en = 1'b0;
    m_offset = 0;
    m_width  = 4_092_000;
    m_every  = 1000;
    m_index  = 0;
    m_target = 0;
    m_cause  = 0;
  endtask

  // Observed pulses
  bit          pulse_high = 1'b0;
  int unsigned pulse_cycles;
  int unsigned pulse_width;
  bit          pulse_cut_ok = 1'b0;
  int unsigned seen_pulses = 0;

  always @(posedge smp_clk) begin
    if (pps_out === 1'bx) begin
      if (smp_sync === 1'b1) fail("pps_out unknown");
    end else if (pps_out && !pulse_high) begin
      pulse_high   = 1'b1;
      pulse_cycles = 1;
      seen_pulses++;
      if (expect_q.size() == 0) begin
        fail($sformatf("unexpected PPS pulse at tick %0d", tick));
        pulse_width = 0;
      end else begin
        pulse_t next;
        next = expect_q.pop_front();
        pulse_width = next.width;
        if (tick != TickW'(next.tick)) begin
          fail($sformatf("PPS pulse at tick %0d, expected %0d", tick, next.tick));
        end else begin
          $display("pulse at tick %0d as expected", tick);
        end
      end
    end else if (pps_out) begin
      pulse_cycles++;
    end else if (pulse_high) begin
      pulse_high = 1'b0;
      if (pulse_cycles != pulse_width && !pulse_cut_ok) begin
        fail($sformatf("PPS pulse %0d ticks wide, expected %0d", pulse_cycles, pulse_width));
      end
    end
  end

  // TIME class sets
  int unsigned set_captured = 0;
  int unsigned set_late = 0;
  int unsigned set_fired = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (time_irq_set[0]) set_captured++;
      if (time_irq_set[1]) set_late++;
      if (time_irq_set[2]) set_fired++;
      if (time_irq_set[31:3] != '0) fail("TIME set outside bits 2:0");
    end else if (time_irq_set != '0) begin
      fail("TIME set during core reset");
    end
  end

  // Register access
  task automatic reg_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
    bit err;
    u_master.write(addr, data, err);
    if (err) fail($sformatf("write of 0x%08h to 0x%05h answered with an error", data, addr));
    unique case (addr)
      RegCtrl: begin
        m_out_en = data[0];
      end
      RegOffset: m_offset = int'(data);
      RegWidth:  m_width = data[23:0];
      RegEvery:  m_every = data[15:0];
      RegIndex:  m_index = data;
      default:   ;
    endcase
  endtask

  task automatic reg_write_error(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
    bit err;
    u_master.write(addr, data, err);
    if (!err) fail($sformatf("write of 0x%08h to 0x%05h was accepted", data, addr));
  endtask

  task automatic reg_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    bit err;
    u_master.read(addr, data, err);
    if (err) fail($sformatf("read of 0x%05h answered with an error", addr));
  endtask

  task automatic reg_check(input logic [ApbAddrW-1:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected) begin
      fail($sformatf("0x%05h reads 0x%08h, expected 0x%08h", addr, data, expected));
    end
  endtask

  task automatic reg_read_error(input logic [ApbAddrW-1:0] addr);
    bit          err;
    logic [31:0] data;
    u_master.read(addr, data, err);
    if (!err) fail($sformatf("read of 0x%05h was accepted", addr));
  endtask

  task automatic wait_smp(input int unsigned cycles);
    repeat (cycles) @(posedge smp_clk);
  endtask

  task automatic wait_core(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Run the tick counter up to t, jumping where nothing is expected
  task automatic wait_tick(input longint unsigned t);
    while (tick_diff(
        t, tick
    ) > 0) begin
      longint unsigned stop;
      stop = t;
      if (expect_q.size() > 0 && tick_diff(expect_q[0].tick, stop) < 0) begin
        stop = expect_q[0].tick;
      end
      if (jump_enable && !pulse_high && tick_diff(stop, tick) > 2 * JumpGuard) begin
        jump = longint'(tick_diff(stop, tick)) - JumpGuard;
      end
      @(posedge smp_clk);
    end
  endtask

  // Epoch fixed by the measurement unit, with the expected outcome
  task automatic fix(input int unsigned index, input longint unsigned epoch_tick);
    @(posedge clk);
    fix_valid <= 1'b1;
    fix_index <= index;
    fix_tick  <= TickW'(epoch_tick);
    predict(index, epoch_tick);
    @(posedge clk);
    fix_valid <= 1'b0;
  endtask

  task automatic predict(input int unsigned index, input longint unsigned epoch_tick);
    longint unsigned target;
    longint signed   lead;
    if (!m_out_en || index != m_index) return;
    m_index += m_every;
    target = (epoch_tick + longint'(m_offset)) & TickMask;
    m_target = target;
    lead = tick_diff(target, tick);
    if (lead <= 0) begin
      if (expect_q.size() != 0) fail("scenario: passed target behind a waiting one");
      expect_late++;
      m_cause = CausePassed;
      $display("target %0d at epoch %0d is %0d ticks late", target, index, -lead);
      return;
    end
    if (lead < SafeLead) fail($sformatf("scenario: target %0d too close to call", target));
    foreach (expect_q[pending]) begin
      if (tick_diff(expect_q[pending].tick, tick) < SafeLead) begin
        fail("scenario: a pulse fires while a target crosses");
      end
    end
    if (expect_q.size() >= 2) begin
      expect_late++;
      m_cause = CauseFull;
      $display("target %0d at epoch %0d finds both registers full", target, index);
      return;
    end
    if (expect_q.size() > 0 && tick_diff(target, expect_q[$].tick) <= 0) begin
      fail("scenario: targets out of order");
    end
    expect_q.push_back('{tick: target, width: m_width});
    expect_fired++;
    $display("target %0d at epoch %0d expected, %0d ticks ahead", target, index, lead);
  endtask

  // Grid of epochs, each fixed when the tick passes the previous one
  task automatic fix_grid(input int unsigned first_index, input longint unsigned first_tick,
                          input longint unsigned period, input int unsigned count);
    longint unsigned epoch_tick;
    epoch_tick = first_tick;
    wait_tick(first_tick - period + FixLag);
    fix(first_index, epoch_tick);
    for (int unsigned step = 1; step < count; step++) begin
      wait_tick(epoch_tick + FixLag);
      epoch_tick += period;
      fix(first_index + step, epoch_tick);
    end
  endtask

  task automatic run_grid(input int unsigned first_index, input longint unsigned first_tick,
                          input longint unsigned period, input int unsigned count);
    fix_grid(first_index, first_tick, period, count);
    wait_tick(first_tick + (count - 1) * period + FixLag);
  endtask

  // Let every expected pulse fire and every report cross
  task automatic drain();
    while (expect_q.size() > 0) begin
      if (tick_diff(tick, expect_q[0].tick) > 4) begin
        fail($sformatf("no PPS pulse at tick %0d", expect_q[0].tick));
        void'(expect_q.pop_front());
      end else begin
        wait_tick(expect_q[0].tick + 1);
      end
    end
    while (pulse_high) @(posedge smp_clk);
    wait_smp(40);
  endtask

  task automatic check_counts(input string where);
    if (expect_q.size() != 0) fail($sformatf("%s: %0d pulses missing", where, expect_q.size()));
    if (set_fired != expect_fired) begin
      fail($sformatf("%s: %0d fired sets, expected %0d", where, set_fired, expect_fired));
    end
    if (set_late != expect_late) begin
      fail($sformatf("%s: %0d late sets, expected %0d", where, set_late, expect_late));
    end
    if (set_captured != expect_stamps) begin
      fail($sformatf("%s: %0d captured sets, expected %0d", where, set_captured, expect_stamps));
    end
    if (seen_pulses != expect_fired) begin
      fail($sformatf("%s: %0d pulses seen, expected %0d", where, seen_pulses, expect_fired));
    end
  endtask

  // PPS input edge at a fixed phase inside a sample cycle
  task automatic pps_edge(input real phase, input int unsigned high_cycles);
    longint unsigned expected;
    @(posedge smp_clk);
    if (jump != 0) fail("scenario: jump pending at an input edge");
    #(phase);
    pps_in   = 1'b1;
    expected = (tick + 1) & TickMask;
    @(posedge smp_clk);
    #1;
    if (tick != TickW'(expected)) fail("scenario: tick moved by other than one at an input edge");
    last_stamp = expected;
    expect_stamps++;
    wait_smp(high_cycles);
    pps_in = 1'b0;
    wait_smp(8);
  endtask

  task automatic check_stamp(input longint unsigned expected, input int unsigned count);
    reg_check(RegInLo, expected[31:0]);
    reg_check(RegInHi, 32'(expected[TickW-1:32]));
    reg_check(RegInCount, count);
  endtask

  task automatic check_status(input logic [31:0] expected, input logic [31:0] mask);
    logic [31:0] data;
    reg_read(RegStatus, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("PPS_STATUS 0x%08h, expected 0x%08h under mask 0x%08h", data, expected, mask));
    end
  endtask

  task automatic pulse_time_lost();
    @(posedge clk);
    status.time_lost <= 1'b1;
    @(posedge clk);
    status.time_lost <= 1'b0;
    m_out_en = 1'b0;
    expect_fired -= expect_q.size();
    expect_q.delete();
  endtask

  task automatic setup_output(input int signed offset, input int unsigned width,
                              input int unsigned every, input int unsigned index);
    reg_write(RegCtrl, 0);
    reg_write(RegOffset, offset);
    reg_write(RegWidth, width);
    reg_write(RegEvery, every);
    reg_write(RegIndex, index);
    reg_write(RegCtrl, 1);
  endtask

  task automatic set_smp_reset(input logic value);
    @(posedge smp_clk);
    #2;
    smp_rst_raw = value;
  endtask

  task automatic core_reset(input int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_core(cycles);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Scenarios
  task automatic test_pps_in();
    longint unsigned stamps[$];
    reg_check(RegInCount, 0);
    for (int unsigned edge_count = 1; edge_count <= 12; edge_count++) begin
      pps_edge(1.0 + $urandom_range(0, 20), $urandom_range(2, 30));
      wait_smp($urandom_range(20, 200));
      check_stamp(last_stamp, edge_count);
    end

    // Across the 32-bit and the 48-bit boundary
    jump = 64'h0000_ffff_ffff_fff0 - tick;
    wait_smp(4);
    pps_edge(7.5, 4);
    wait_smp(30);
    check_stamp(last_stamp, 13);
    jump = (64'h0001_0000_0000_0000 - 12 - tick) & TickMask;
    wait_smp(4);
    for (int unsigned edge_count = 14; edge_count <= 15; edge_count++) begin
      pps_edge(20.0, 1);
      wait_smp(30);
      check_stamp(last_stamp, edge_count);
    end
    jump = (64'hffff_fffe_0000 - 40 - tick) & TickMask;
    wait_smp(20);
    pps_edge(3.0, 60);
    wait_smp(30);
    check_stamp(last_stamp, 16);
    wait_smp(10);
    check_counts("pps_in");
  endtask

  task automatic test_pps_out();
    longint unsigned first;
    logic [31:0] data;

    // Offset 0, every second epoch, at real time
    first = 100_000;
    setup_output(0, 37, 2, 10);
    run_grid(10, first, Period1k, 5);
    drain();
    check_counts("offset 0");
    reg_check(RegOutCount, expect_fired);
    reg_check(RegTargetLo, m_target[31:0]);
    reg_check(RegTargetHi, 32'(m_target[TickW-1:32]));
    reg_check(RegIndex, m_index);

    // Negative offsets inside the lead, then positive ones, with jumps
    jump_enable = 1'b1;
    first = tick + 2 * Period1k;
    setup_output(-int'(Period1k - 200), 5, 1, 100);
    run_grid(100, first, Period1k, 4);
    drain();
    check_counts("offset -(P - 200)");
    first = tick + 2 * Period1k;
    setup_output(-int'(Period1k / 2), 1, 3, 200);
    run_grid(200, first, Period1k, 9);
    drain();
    check_counts("offset -P/2");
    first = tick + 2 * Period1k;
    setup_output(1000, 12, 1, 300);
    run_grid(300, first, Period1k, 4);
    drain();
    check_counts("offset +1000");
    first = tick + 2 * Period1k;
    setup_output(int'(Period1k - 300), 100, 1, 400);
    run_grid(400, first, Period1k, 4);
    drain();
    check_counts("offset +(P - 300)");

    // A fractional grid as the measurement unit makes it, ticks 40,920.5 apart
    first = tick + 2 * Period1k;
    setup_output(-3, 2, 1, 500);
    begin
      longint unsigned fixed;
      fixed = first << 1;
      wait_tick(first - Period1k + FixLag);
      fix(500, fixed >> 1);
      for (int unsigned step = 1; step < 6; step++) begin
        wait_tick((fixed >> 1) + FixLag);
        fixed += 2 * Period1k + 1;
        fix(500 + step, fixed >> 1);
      end
    end
    drain();
    check_counts("fractional grid");

    // Random offsets inside the lead and below one period, random widths
    for (int unsigned round = 0; round < 4; round++) begin
      int signed   offset;
      int unsigned every;
      offset = $urandom_range(0, 2 * (Period1k - 300)) - int'(Period1k - 300);
      every  = $urandom_range(1, 3);
      first  = tick + 2 * Period1k;
      setup_output(offset, $urandom_range(1, 2000), every, 600 + 10 * round);
      run_grid(600 + 10 * round, first, Period1k, 2 + 2 * every);
      drain();
      check_counts($sformatf("random offset %0d, every %0d", offset, every));
    end
    reg_check(RegOutCount, expect_fired);
    reg_read(RegStatus, data);
    if (data[2:0] != 0) fail($sformatf("PPS_STATUS 0x%08h after the last pulse", data));
  endtask

  task automatic test_1hz();
    longint unsigned first;
    jump_enable = 1'b1;

    // Each schedule arrives about 990 ms before the armed pulse fires
    first = 2 * longint'(Period1Hz);
    setup_output(TenMs, 4092, 1, 7);
    wait_tick(first - Period1Hz + FixLag);
    fix(7, first);
    for (int unsigned second = 1; second < 5; second++) begin
      longint unsigned epoch_tick;
      epoch_tick = first + longint'(second) * Period1Hz;
      wait_tick(epoch_tick - Period1Hz + FixLag);
      fix(7 + second, epoch_tick);
      wait_smp(30);
      check_status((1 << StatusArmed) | (1 << StatusWaiting), 32'h7);
      if (expect_q.size() != 2) fail("scenario: two targets should be outstanding");
    end
    drain();
    check_counts("1 Hz, +10 ms");
    reg_check(RegOutCount, 5);

    // Offsets 0 and -500 ms at 1 Hz
    first = tick + 2 * longint'(Period1Hz);
    setup_output(0, 1000, 1, 20);
    run_grid(20, first, Period1Hz, 3);
    drain();
    check_counts("1 Hz, offset 0");
    first = tick + 2 * longint'(Period1Hz);
    setup_output(-int'(Period1Hz / 2), 1000, 1, 30);
    run_grid(30, first, Period1Hz, 3);
    drain();
    check_counts("1 Hz, -500 ms");
  endtask

  task automatic test_late();
    longint unsigned first;
    jump_enable = 1'b1;

    // Offset beyond the lead: the target has passed when it arrives
    first = tick + 2 * Period1k;
    setup_output(-int'(Period1k + 100), 10, 1, 0);
    run_grid(0, first, Period1k, 3);
    drain();
    check_counts("offset -(P + 100)");
    check_status(CausePassed << CauseShift, 32'h30);

    // Offset of two and a half intervals: the third target finds no register
    first = tick + 2 * Period1k;
    setup_output(int'(Period1k * 5 / 2), 10, 1, 10);
    run_grid(10, first, Period1k, 6);
    drain();
    check_counts("offset +2.5 P");
    check_status(CauseFull << CauseShift, 32'h30);

    // A late target leaves the output enabled, and the next one fires
    first = tick + 2 * Period1k;
    setup_output(-int'(Period1k + 100), 10, 1, 20);
    run_grid(20, first, Period1k, 2);
    reg_write(RegCtrl, 0);
    reg_write(RegOffset, 50);
    reg_write(RegCtrl, 1);
    run_grid(22, tick + Period1k, Period1k, 2);
    drain();
    check_counts("late then on time");

    // With the sample clock stopped the crossing holds one target and the
    // send register a second, so a third finds no room. The outcome is
    // predicted here rather than from the tick.
    jump_enable = 1'b0;
    setup_output(100, 10, 1, 40);
    m_out_en = 1'b0;
    wait_smp(20);
    smp_run = 1'b0;
    wait_core(100);
    first = tick;
    fix(40, first + 1000);
    wait_core(50);
    fix(41, first + 2000);
    wait_core(50);
    fix(42, first + 3000);
    wait_core(50);
    check_status((1 << StatusQueued) | (CauseFull << CauseShift), 32'h34);
    m_out_en = 1'b1;
    m_index  = 43;
    expect_q.push_back('{tick: first + 1100, width: 10});
    expect_q.push_back('{tick: first + 2100, width: 10});
    expect_fired += 2;
    expect_late++;
    smp_run = 1'b1;
    drain();
    check_counts("send register full");
    reg_check(RegIndex, 43);
  endtask

  task automatic test_lost();
    longint unsigned first;
    jump_enable = 1'b1;

    // Time lost with one target armed and one waiting
    first = tick + 2 * Period1k;
    setup_output(int'(Period1k / 2), 20, 1, 0);
    wait_tick(first - Period1k + FixLag);
    fix(0, first);
    wait_tick(first + FixLag);
    fix(1, first + Period1k);
    wait_smp(30);
    check_status(32'h3, 32'hf);
    pulse_time_lost();
    wait_smp(30);
    check_status(1 << StatusStopped, 32'hf);
    reg_check(RegCtrl, 0);
    wait_tick(first + 2 * Period1k);
    check_counts("time lost");

    // A fix in the cycle of time lost schedules nothing
    reg_write(RegIndex, 5);
    reg_write(RegCtrl, 1);
    check_status(0, 32'h8);
    @(posedge clk);
    fix_valid <= 1'b1;
    fix_index <= 5;
    fix_tick <= tick + 1000;
    status.time_lost <= 1'b1;
    @(posedge clk);
    fix_valid <= 1'b0;
    status.time_lost <= 1'b0;
    m_out_en = 1'b0;
    wait_smp(40);
    reg_check(RegIndex, 5);
    check_status(1 << StatusStopped, 32'hf);

    // Clearing the enable also cancels
    first = tick + 2 * Period1k;
    setup_output(100, 20, 1, 10);
    wait_tick(first - Period1k + FixLag);
    fix(10, first);
    wait_smp(30);
    check_status(32'h1, 32'hf);
    reg_write(RegCtrl, 0);
    expect_fired -= expect_q.size();
    expect_q.delete();
    wait_smp(30);
    wait_tick(first + 200);
    check_status(32'h0, 32'hf);

    // The output runs again once enabled
    first = tick + 2 * Period1k;
    setup_output(1000, 20, 1, 20);
    run_grid(20, first, Period1k, 3);
    drain();
    check_counts("after time lost");
  endtask

  task automatic test_resets();
    longint unsigned first;
    logic [31:0] data;

    // Core reset with a pulse high, a target armed and one waiting. With an
    // offset just over one period the next target is fixed right after the
    // pulse starts.
    jump_enable = 1'b1;
    first = tick + 2 * Period1k;
    setup_output(int'(Period1k + 20), 500, 1, 0);
    fix_grid(0, first, Period1k, 3);
    wait_tick(first + Period1k + 120);
    if (!pulse_high) fail("scenario: pulse should be high");
    check_status(32'h3, 32'h3);
    expect_fired -= expect_q.size();
    expect_q.delete();
    fork
      core_reset(CoreResetCycles);
      begin
        // An access held through reset is answered only after it
        @(posedge clk);
        reg_bus.req   <= 1'b1;
        reg_bus.write <= 1'b0;
        reg_bus.addr  <= RegWidth;
        reg_bus.wstrb <= '0;
        while (rst_n !== 1'b0) @(posedge clk);
        while (rst_n !== 1'b1) begin
          @(posedge clk);
          if (reg_bus.ack) fail("ack during core reset");
        end
        do @(posedge clk); while (!reg_bus.ack);
        if (reg_bus.err || reg_bus.rdata != 4_092_000) fail("first access after core reset");
        reg_bus.req <= 1'b0;
      end
    join
    mirror_reset();
    set_fired = 0;
    set_late = 0;
    set_captured = 0;
    expect_fired = 0;
    expect_late = 0;
    expect_stamps = 0;
    seen_pulses = 0;
    while (pulse_high) @(posedge smp_clk);
    wait_tick(first + 4 * Period1k);
    check_counts("core reset");
    reg_check(RegCtrl, 0);
    reg_check(RegOutCount, 0);
    check_status(32'h0, 32'h3f);

    // Input edges during and after a core reset
    jump_enable = 1'b0;
    fork
      core_reset(CoreResetCycles);
      begin
        wait_core(100);
        pps_edge(4.0, 2);
        expect_stamps--;
      end
    join
    reg_check(RegInCount, 0);
    pps_edge(9.0, 2);
    wait_smp(30);
    check_stamp(last_stamp, 1);

    // Sample reset with a pulse high and targets waiting
    jump_enable = 1'b1;
    first = tick + 2 * Period1k;
    setup_output(int'(Period1k + 20), 500, 1, 50);
    fix_grid(50, first, Period1k, 3);
    wait_tick(first + Period1k + 120);
    check_status(32'h3, 32'h3);
    if (!pulse_high) fail("scenario: pulse should be high");
    expect_fired -= expect_q.size();
    expect_q.delete();
    pulse_cut_ok = 1'b1;
    jump_enable  = 1'b0;
    set_smp_reset(1'b0);
    wait_smp(SampleResetCycles);
    set_smp_reset(1'b1);

    // An input edge in the first cycle after the reset ends: the reset
    // synchronizer releases two edges after the raw reset
    wait_smp(1);
    if (pps_out !== 1'b0) fail("pps_out high after sample reset");
    pulse_cut_ok = 1'b0;
    pps_edge(0.5, 3);
    wait_smp(30);
    check_stamp(last_stamp, 2);
    if (last_stamp != 1) fail($sformatf("first stamp after sample reset is %0d", last_stamp));
    wait_smp(100);
    pulse_time_lost();
    wait_smp(30);
    reg_check(RegCtrl, 0);
    jump_enable = 1'b1;
    wait_tick(4 * Period1k);
    check_counts("sample reset");

    // Both sides run again in the new time base
    first = tick + 2 * Period1k;
    setup_output(-1000, 30, 1, 60);
    run_grid(60, first, Period1k, 3);
    drain();
    check_counts("after resets");
    reg_read(RegOutCount, data);
    if (data != expect_fired) fail("PPS_OUT_COUNT after resets");
  endtask

  task automatic test_regs();
    // Reset values
    reg_check(RegCtrl, 0);
    reg_check(RegOffset, 0);
    reg_check(RegWidth, 4_092_000);
    reg_check(RegEvery, 1000);
    reg_check(RegIndex, 0);
    reg_check(RegStatus, 0);
    reg_check(RegTargetLo, 0);
    reg_check(RegTargetHi, 0);
    reg_check(RegInLo, 0);
    reg_check(RegInHi, 0);
    reg_check(RegInCount, 0);
    reg_check(RegOutCount, 0);

    // Read and write
    reg_write(RegOffset, 32'h8000_0001);
    reg_check(RegOffset, 32'h8000_0001);
    reg_write(RegWidth, 32'hffff_ffff);
    reg_check(RegWidth, 32'h00ff_ffff);
    reg_write(RegEvery, 32'h1234_5678);
    reg_check(RegEvery, 32'h0000_5678);
    reg_write(RegIndex, 32'hdead_beef);
    reg_check(RegIndex, 32'hdead_beef);
    reg_write(RegCtrl, 32'hffff_fffe);
    reg_check(RegCtrl, 0);

    // Byte strobes
    begin
      bit          err;
      logic [31:0] unused;
      u_master.access(1'b1, RegOffset, 32'h1122_3344, 4'b0101, unused, err);
      if (err) fail("strobed write refused");
      reg_check(RegOffset, 32'h8022_0044);
      u_master.access(1'b1, RegWidth, 32'h0000_0000, 4'b1000, unused, err);
      if (err) fail("strobed write of the top byte refused");
      u_master.access(1'b1, RegWidth, 32'h0000_0000, 4'b0111, unused, err);
      if (!err) fail("strobed write making WIDTH zero accepted");
      reg_check(RegWidth, 32'h00ff_ffff);
    end

    // Refused writes and unknown offsets
    reg_write_error(RegWidth, 0);
    reg_write_error(RegEvery, 32'hffff_0000);
    reg_write_error(RegStatus, 1);
    reg_write_error(RegTargetLo, 1);
    reg_write_error(RegTargetHi, 1);
    reg_write_error(RegInLo, 1);
    reg_write_error(RegInHi, 1);
    reg_write_error(RegInCount, 1);
    reg_write_error(RegOutCount, 1);
    reg_read_error('h530);
    reg_read_error('h5fc);
    reg_read_error('h502);
    reg_write_error('h501, 1);
    reg_read_error('h400);
    reg_write(RegCtrl, 1);
    reg_write_error(RegEvery, 5);
    reg_write_error(RegIndex, 5);
    reg_check(RegEvery, 32'h0000_5678);
    reg_check(RegIndex, 32'hdead_beef);
    reg_write(RegOffset, 7);
    reg_write(RegWidth, 9);
    reg_write(RegCtrl, 0);
    reg_write(RegEvery, 5);
    reg_write(RegIndex, 5);
    reg_check(RegEvery, 5);
    reg_check(RegIndex, 5);
    check_counts("registers");
  endtask

  // Main
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "pps_out";
    mirror_reset();
    rst_n            = 1'b0;
    smp_rst_raw      = 1'b0;
    pps_in           = 1'b0;
    fix_valid        = 1'b0;
    fix_index        = '0;
    fix_tick         = '0;
    status.time_lost = 1'b0;

    // The first access is raised while the core is still in reset
    wait_smp(6);
    set_smp_reset(1'b1);
    fork
      begin
        wait_core(40);
        @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        logic [31:0] data;
        bit          err;
        wait_core(30);
        u_master.read(RegWidth, data, err);
        if (err || data != 4_092_000) fail("first access after reset");
        if (rst_n !== 1'b1) fail("access answered in reset");
      end
    join
    wait_smp(20);

    unique case (test_name)
      "pps_in":  test_pps_in();
      "pps_out": test_pps_out();
      "1hz":     test_1hz();
      "late":    test_late();
      "lost":    test_lost();
      "resets":  test_resets();
      "regs":    test_regs();
      default:   fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0 && u_master.errors == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $display("TEST FAILED: %s, %0d errors", test_name, errors + u_master.errors);
    end
    $finish;
  end

endmodule

// Top-level testbench of lfg_top. A test is chosen with +TEST. The register
// smoke test is self-contained; the others run a script and expected record
// units that the test's prepare step wrote with the transaction model.
`timescale 1ns / 1ps
module lfg_tb_top;
  import lfg_pkg::*;

  localparam realtime ClkHalf = 1.111ns;
  localparam realtime SmpHalf = 12.219ns;
  localparam int unsigned IdValue = 32'h4c46_4711;

  // Reset value of the tick counter. A test of the 48-bit wrap starts it the
  // number of blocks before the wrap that LFG_TB_WRAP_BLOCKS gives.
`ifdef LFG_TB_WRAP_BLOCKS
  localparam logic [TickW-1:0] TickStart = TickW'(0) - TickW'(`LFG_TB_WRAP_BLOCKS * SamplesPerBlock);
`else
  localparam logic [TickW-1:0] TickStart = '0;
`endif
`ifdef LFG_REDUCED
  localparam int unsigned BuildValue = 32'h0001_1010;
`else
  localparam int unsigned BuildValue = 32'h0004_8060;
`endif

  // Register addresses used by the scripts' own commands
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegTickLo = 'h00c;
  localparam int unsigned RegTickHi = 'h010;
  localparam int unsigned RegSnapStatus = 'h108;
  localparam int unsigned RegSeqCmd = 'h440;
  localparam int unsigned RegSeqStatus = 'h444;
  localparam int unsigned RegSeqStampLo = 'h448;
  localparam int unsigned RegSeqStampHi = 'h44c;
  localparam int unsigned RegSeqEpoch = 'h450;
  localparam int unsigned SnapDone = 3;
  localparam int unsigned SnapFailed = 4;

  logic clk = 1'b0;
  logic smp_clk = 1'b0;
  logic rst_n;
  logic smp_rst_n;
  logic l1_i;
  logic l1_q;
  logic l5_i;
  logic l5_q;
  logic l1_i_mag;
  logic l1_q_mag;
  logic l5_i_mag;
  logic l5_q_mag;
  logic [7:0] l1_gain;
  logic [7:0] l5_gain;
  logic pps_in = 1'b0;
  logic pps_out;
  logic [ApbAddrW-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [RegW-1:0] pwdata;
  logic [RegW/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [RegW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic [AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [AxiLenW-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiDataW/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic irq_epoch;
  logic irq_snapshot;
  logic irq_acq;
  logic irq_channel;
  logic irq_time;
  logic irq_error;

  // Clocks with a random phase between them
  initial begin
    realtime offset;
    offset = $urandom_range(24437) * 1ps;
    #(offset);
    forever #(SmpHalf) smp_clk = ~smp_clk;
  end

  // The core clock can be slowed or held low from a script, so that a channel
  // overruns or the sample FIFOs overflow
  realtime clk_half = ClkHalf;
  bit clk_held = 1'b0;

  initial begin
    forever begin
      #(clk_half);
      if (!clk_held || clk) clk = ~clk;
    end
  end

  lfg_top #(
      .TickStart(TickStart)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .smp_clk     (smp_clk),
      .smp_rst_n   (smp_rst_n),
      .l1_i        (l1_i),
      .l1_q        (l1_q),
      .l5_i        (l5_i),
      .l5_q        (l5_q),
      .l1_i_mag    (l1_i_mag),
      .l1_q_mag    (l1_q_mag),
      .l5_i_mag    (l5_i_mag),
      .l5_q_mag    (l5_q_mag),
      .l1_gain     (l1_gain),
      .l5_gain     (l5_gain),
      .pps_in      (pps_in),
      .pps_out     (pps_out),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .awid        (awid),
      .awaddr      (awaddr),
      .awlen       (awlen),
      .awsize      (awsize),
      .awburst     (awburst),
      .awcache     (awcache),
      .awprot      (awprot),
      .awvalid     (awvalid),
      .awready     (awready),
      .wdata       (wdata),
      .wstrb       (wstrb),
      .wlast       (wlast),
      .wvalid      (wvalid),
      .wready      (wready),
      .bid         (bid),
      .bresp       (bresp),
      .bvalid      (bvalid),
      .bready      (bready),
      .irq_epoch   (irq_epoch),
      .irq_snapshot(irq_snapshot),
      .irq_acq     (irq_acq),
      .irq_channel (irq_channel),
      .irq_time    (irq_time),
      .irq_error   (irq_error)
  );

  lfg_tb_resets resets (
      .clk      (clk),
      .smp_clk  (smp_clk),
      .rst_n    (rst_n),
      .smp_rst_n(smp_rst_n)
  );

  lfg_tb_front_end front_end (
      .smp_clk  (smp_clk),
      .smp_rst_n(smp_rst_n),
      .l1_gain  (l1_gain),
      .l5_gain  (l5_gain),
      .l1_i     (l1_i),
      .l1_q     (l1_q),
      .l5_i     (l5_i),
      .l5_q     (l5_q),
      .l1_i_mag (l1_i_mag),
      .l1_q_mag (l1_q_mag),
      .l5_i_mag (l5_i_mag),
      .l5_q_mag (l5_q_mag)
  );

  lfg_tb_apb_master apb (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  lfg_tb_axi_mem axi_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready)
  );

  lfg_tb_axi_check axi_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready)
  );

  lfg_tb_watchdog watchdog (.clk(clk));

  lfg_tb_ring_reader #(.Ring(RING_OBS)) obs_ring (.clk(clk));

  lfg_tb_ring_reader #(.Ring(RING_ACQ)) acq_ring (.clk(clk));

  lfg_tb_rec_check obs_check ();

  lfg_tb_ring_reader #(.Ring(RING_SNAP)) snap_ring (.clk(clk));

  lfg_tb_snap_check snap_check ();

  lfg_tb_scoreboard board (.clk(clk));

  // The trace and the dump count read internal streams that a netlist no
  // longer has
`ifndef LFG_GATE
  lfg_tb_trace trace (.clk(clk));

  lfg_tb_dump_count dump_count (.clk(clk));
`endif

  // Outputs held at their reset values while the core is in reset. Reset is
  // synchronous, so the check starts on the second cycle of reset.
  logic core_reset_seen = 1'b0;
  always @(posedge clk) begin
    if (core_reset_seen && dut.core_rst_n === 1'b0) begin
      if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0 || awvalid !== 1'b0 ||
          wvalid !== 1'b0 || bready !== 1'b0 ||
          {irq_epoch, irq_snapshot, irq_acq, irq_channel, irq_time, irq_error} !== '0) begin
        board.fail("an output is not at its reset value while the core is in reset");
      end
    end
    core_reset_seen = dut.core_rst_n === 1'b0;
  end

  // AXI write channel properties of the top level
  always @(posedge clk) begin
    if (rst_n && awvalid) begin
      if (awid !== '0 || awsize !== 3'd4 || awburst !== 2'b01 || awcache !== 4'b0011 ||
          awprot !== 3'b000) begin
        board.fail($sformatf(
                   "AW attributes id %0h size %0h burst %0h cache %0h prot %0h",
                   awid,
                   awsize,
                   awburst,
                   awcache,
                   awprot
                   ));
      end
      if (awlen > 8'd15) board.fail($sformatf("AW burst of %0d beats", awlen + 1));
    end
  end

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "regs_smoke";
    void'($value$plusargs("APB_GAP=%d", apb.gap_max));
    void'($value$plusargs("SMP_LEAD=%d", front_end.lead));
    $display("test %s", test);
    case (test)
      "regs_smoke": regs_smoke();
      default: run_script("script.txt");
    endcase
    board.finish();
  end

  // Register smoke test
  // Global registers, reset values and unmapped addresses follow the specification's register section
  task automatic regs_smoke();
    bit [RegW-1:0] value;
    int unsigned start_delay;

    // Access in the first cycle after reset ends, at a random offset from it
    start_delay = $urandom_range(3);
    fork
      resets.power_up();
    join
    repeat (start_delay) @(posedge clk);
    apb.read_check(RegId, IdValue);
    board.note($sformatf(
               "first access %0d cycles after the raw reset release, %0d wait cycles",
               start_delay,
               apb.last_wait
               ));

    apb.read_check('h004, BuildValue);
    apb.read_check('h008, 0);
    apb.write('h008, 32'ha5a5_5a5a);
    apb.read_check('h008, 32'ha5a5_5a5a);
    apb.write('h008, 32'h1234_5678, 4'b0101);
    apb.read_check('h008, 32'ha534_5a78);
    apb.write_error('h000, 32'h1);
    apb.write_error('h004, 32'h1);
    apb.write_error('h00c, 32'h1);
    apb.write_error('h010, 32'h1);
    apb.write_error('h014, 32'h1);
    apb.read_check('h000, IdValue);

    // Interrupt registers at reset
    for (int unsigned offset = 'h100; offset <= 'h12c; offset += 4) begin
      apb.read_check(offset, 0);
    end
    for (int unsigned offset = 'h140; offset <= 'h148; offset += 4) apb.read_check(offset, 0);
    for (int unsigned offset = 'h150; offset <= 'h158; offset += 4) apb.read_check(offset, 0);
    apb.write_error('h118, 32'h1);

    // Unit registers at reset
    apb.read_check('h200, 32'h0a);
    apb.read_check('h204, 0);
    apb.read_check('h218, 0);
    for (int ring = 0; ring < NumRings; ring++) begin
      for (int unsigned offset = 0; offset <= 'h24; offset += 4) begin
        apb.read_check('h300 + 'h40 * ring + offset, 0);
      end
    end
    apb.read_check('h400, 0);
    apb.read_check('h404, 40920);
    apb.read_check('h414, 0);
    apb.read_check('h418, 0);
    apb.read_check('h424, 0);
    apb.read_check('h428, 0);
    apb.read_check('h444, 0);
    apb.read_check('h800, 0);
    apb.read_check('h1014, 0);
    for (int chan = 0; chan < NumChannels; chan += (chan == 0) ? 1 : int'(NumChannels) - 2) begin
      int unsigned window;
      window = 'h10000 + 'h100 * chan;
      apb.read_check(window + 'h04, 0);
      apb.read_check(window + 'h10, 0);
      apb.read_check(window + 'h14, 16384);
      apb.read_check(window + 'h18, 0);
      apb.read_check(window + 'h44, 1023);
      apb.read_check(window + 'h6c, 1);
      apb.read_check(window + 'h80, 32'h0502);
      apb.read_check(window + 'hac, 32'h1000_0800);
    end
    apb.read_check('h20000, 0, 0);

    // Unmapped and illegal accesses
    apb.read_error('h018);
    apb.read_error('h0fc);
    apb.read_error('h130);
    apb.read_error('h1fc);
    apb.read_error('h02);
    apb.write_error('h00a, 32'h1);
    apb.read_error('h0700);
    apb.read_error('h0900);
    apb.read_error('h2000);
    apb.read_error('h1100);
    apb.read_error('h5fc);
    apb.read_error('h600);
    apb.write_error('h600, 32'h1);
    apb.read_error('h10000 + 'h20);
    apb.read_check('h10000 + 'he0, 32'h004);
    apb.read_error('h10000 + 'he4);
    for (int unsigned offset = 'he8; offset <= 'hfc; offset += 4)
      apb.read_check('h10000 + offset, 0);
    apb.read_error('h10000 + 'hc0);
    apb.read_error('h10000 + 'h100 * NumChannels);
    apb.read_error('h16000);
    apb.read_error('h1f000);
    apb.read_error('h28000);
    apb.read_error('hffffc);

    // Width and gain pages of both bands, and the holes around them. They are
    // read last, so that the capture command above still comes before the
    // first block completes, when it must answer PSLVERR.
    for (int unsigned offset = 'h21c; offset < 'h300; offset += 4) begin
      if (offset < 'h240 || offset >= 'h2c0 || (offset & 'h3f) >= 'h34) begin
        apb.read_error(20'(offset));
      end else begin
        case (offset & 'h3f)
          'h10: apb.read_check(20'(offset), 32'h5555_0560);
          'h14: apb.read_check(20'(offset), 32'h0000_ff00);
          'h18, 'h1c: apb.read_check(20'(offset), 32'h80);
          // GAIN_TICK_LO is 0 until the ring writer's first word w0 and then
          // holds the resent word's tick 64 (w0 + 2), a multiple of 64 that
          // depends on when the core left reset
          'h2c: apb.read_check(20'(offset), 0, 32'hffff_f03f);
          default: apb.read_check(20'(offset), 0);
        endcase
      end
    end

    apb.read_check('h008, 32'ha534_5a78);
  endtask

  // Scripted tests
  task automatic read_tick(output longint unsigned tick);
    bit [RegW-1:0] low;
    bit [RegW-1:0] high;
    apb.read(RegTickLo, low);
    apb.read(RegTickHi, high);
    tick = {high[15:0], low};
  endtask

  // Tick order modulo 2^48, so waits work across the wrap of receiver time
  function automatic bit tick_before(input longint unsigned first, input longint unsigned second);
    logic [TickW-1:0] difference;
    difference = TickW'(first - second);
    return difference[TickW-1];
  endfunction

  task automatic wait_tick(input longint unsigned target);
    longint unsigned tick;
    do begin
      repeat (40) @(posedge clk);
      read_tick(tick);
    end while (tick_before(
        tick, target
    ));
  endtask

  // Waits until the writer has written words lo to hi of a block
  task automatic wait_block(input longint unsigned block, input int unsigned low,
                            input int unsigned high);
    longint unsigned tick;
    do begin
      repeat (8) @(posedge clk);
      read_tick(tick);
    end while (tick_before(
        tick, block * SamplesPerBlock + low * SamplesPerWord
    ));
    if (tick_before(block * SamplesPerBlock + high * SamplesPerWord, tick)) begin
      board.fail($sformatf(
                 "writer tick %0d passed words %0d to %0d of block %0d", tick, low, high, block));
    end
  endtask

  task automatic sequencer(input int unsigned chan, input int unsigned kind,
                           input longint unsigned expected_block,
                           input int unsigned expected_epoch);
    bit [RegW-1:0] status;
    bit [RegW-1:0] stamp_low;
    bit [RegW-1:0] stamp_high;
    bit [RegW-1:0] epoch;
    longint unsigned block;
    apb.write(RegSnapStatus, (1 << SnapDone) | (1 << SnapFailed));
    apb.write(RegSeqCmd, chan | (kind << 8));
    do begin
      repeat (16) @(posedge clk);
      apb.read(RegSnapStatus, status);
    end while (!status[SnapDone] && !status[SnapFailed]);
    apb.read(RegSeqStatus, status);
    apb.read(RegSeqStampLo, stamp_low);
    apb.read(RegSeqStampHi, stamp_high);
    apb.read(RegSeqEpoch, epoch);
    block = {stamp_high[6:0], stamp_low};
    board.note($sformatf(
               "sequencer: channel %0d kind %0d status 0x%08h B_eff %0d epoch %0d",
               chan,
               kind,
               status,
               block,
               epoch
               ));
    if (status[1] || status[0] || status[22:16] != chan) begin
      board.fail($sformatf(
                 "sequencer request for channel %0d ended with SEQ_STATUS 0x%08h", chan, status));
    end
    if (block != expected_block) begin
      board.fail(
          $sformatf(
          "channel %0d stamped B_eff %0d, the script planned %0d", chan, block, expected_block));
    end
    if (epoch != expected_epoch) begin
      board.fail($sformatf(
                 "channel %0d next epoch %0d, the model expects %0d", chan, epoch, expected_epoch));
    end
  endtask

  // Ring polling in the background while the script runs
  bit polling = 1'b0;
  int unsigned poll_interval = 3000;

  task automatic poll_rings();
    int unsigned new_units;
    logic [AxiDataW-1:0] unit[$];
    obs_ring.poll(new_units);
    while (obs_ring.units_pending() != 0) begin
      obs_ring.take(unit);
      obs_check.check_unit(unit);
    end
  endtask

  initial begin
    forever begin
      repeat (poll_interval) @(posedge clk);
      if (polling && rst_n) poll_rings();
    end
  end

  task automatic wait_records(input longint unsigned limit_cycles);
    longint unsigned waited = 0;
    while (!obs_check.all_checked() && waited < limit_cycles) begin
      repeat (1000) @(posedge clk);
      waited += 1000;
    end
    poll_rings();
    if (!obs_check.all_checked()) begin
      board.fail(
          $sformatf(
          "only %0d of %0d expected units arrived", obs_check.checked, obs_check.expected_units()));
    end
  endtask

  // Engine busy and lag from the scheduler's counters, against a busy limit in percent
  task automatic engine_report(input int unsigned busy_limit);
    bit [RegW-1:0] cycles;
    bit [RegW-1:0] busy[NumEngines];
    bit [RegW-1:0] bursts[NumEngines];
    bit [RegW-1:0] max_lag;
    apb.read('h1000, cycles);
    apb.read('h1004, busy[0]);
    apb.read('h1008, busy[1]);
    apb.read('h100c, bursts[0]);
    apb.read('h1010, bursts[1]);
    apb.read('h1014, max_lag);
    for (int engine = 0; engine < NumEngines; engine++) begin
      real percent;
      percent = (cycles == 0) ? 0.0 : 100.0 * real'(busy[engine]) / real'(cycles);
      board.note($sformatf(
                 "engine %0d: busy %0d of %0d cycles (%.1f%%), %0d bursts",
                 engine,
                 busy[engine],
                 cycles,
                 percent,
                 bursts[engine]
                 ));
      if (percent > real'(busy_limit)) begin
        board.fail($sformatf("engine %0d busy %.1f%%, above %0d%%", engine, percent, busy_limit));
      end
    end
    board.note($sformatf("largest lag at issue: %0d blocks", max_lag));
    if (max_lag >= LagOverrun) board.fail($sformatf("lag reached %0d blocks", max_lag));
  endtask

  // Throughput figures over APB: busy of both engines, the largest lag at issue and the channels
  // that overran, against a busy limit in percent. Every one of the first `channels` must still track.
  task automatic throughput_report(input int unsigned busy_limit, input int unsigned channels);
    localparam int unsigned StateTracking = 2;
    localparam int unsigned CauseOverrun = 8;
    bit [RegW-1:0] cycles;
    bit [RegW-1:0] busy[NumEngines];
    bit [RegW-1:0] max_lag;
    bit [RegW-1:0] status;
    int unsigned percent[NumEngines];
    int unsigned overruns = 0;
    int unsigned not_tracking = 0;
    apb.read('h1000, cycles);
    apb.read('h1004, busy[0]);
    apb.read('h1008, busy[1]);
    apb.read('h1014, max_lag);
    for (int engine = 0; engine < NumEngines; engine++) begin
      percent[engine] = (cycles == 0) ? 100 : int'((100.0 * real'(busy[engine])) / real'(cycles) + 0.5);
    end
    for (int chan = 0; chan < int'(channels); chan++) begin
      apb.read('h10000 + 'h100 * chan + 'h04, status);
      if (status[CauseOverrun]) overruns++;
      if (status[2:0] != StateTracking) not_tracking++;
    end
    $display("engine busy: e0 %0d%%, e1 %0d%%, max lag %0d blocks, overruns %0d", percent[0],
             percent[1], max_lag, overruns);
    board.note($sformatf(
               "over %0d cycles: busy %0d and %0d cycles, %0d channels not tracking",
               cycles,
               busy[0],
               busy[1],
               not_tracking
               ));
    if (cycles == 0) board.fail("CYCLES reads 0");
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (real'(busy[engine]) * 100.0 > real'(busy_limit) * real'(cycles)) begin
        board.fail($sformatf("engine %0d busy above %0d%%", engine, busy_limit));
      end
    end
    if (overruns != 0) board.fail($sformatf("%0d channels overran", overruns));
    if (max_lag >= LagOverrun) board.fail($sformatf("lag reached %0d blocks", max_lag));
    if (not_tracking != 0) board.fail($sformatf("%0d channels are not tracking", not_tracking));
  endtask

  task automatic wait_units(input int unsigned count, input longint unsigned limit_cycles);
    longint unsigned waited = 0;
    while (obs_check.checked < count && waited < limit_cycles) begin
      repeat (1000) @(posedge clk);
      waited += 1000;
    end
    if (obs_check.checked < count) begin
      board.fail($sformatf("only %0d of %0d units arrived in time", obs_check.checked, count));
    end
  endtask

  longint unsigned core_cycles = 0;
  always @(posedge clk) core_cycles <= core_cycles + 1;

  // Polls a register until the masked value matches, or fails after the limit
  task automatic wait_register(input int unsigned address, input bit [RegW-1:0] mask,
                               input bit [RegW-1:0] value, input longint unsigned limit_cycles);
    bit [RegW-1:0] seen;
    longint unsigned waited;
    longint unsigned start;
    start = core_cycles;
    apb.read(address, seen);
    waited = core_cycles - start;
    while ((seen & mask) != value && waited < limit_cycles) begin
      repeat (200) @(posedge clk);
      apb.read(address, seen);
      waited = core_cycles - start;
    end
    if ((seen & mask) != value) begin
      board.fail($sformatf(
                 "register 0x%05h reads 0x%08h after %0d cycles, wanted 0x%08h under 0x%08h",
                 address,
                 seen,
                 waited,
                 value,
                 mask
                 ));
    end else begin
      board.note($sformatf("register 0x%05h reads 0x%08h after %0d cycles", address, seen, waited));
    end
  endtask

  function automatic string acq_fields(input logic [2*AxiDataW-1:0] value);
    return $sformatf(
        {
          "type %0h band %0d peaks %0d tag %04h noise %0d powers %0d %0d %0d ",
          "phases %0d %0d %0d bins %0d %0d %0d snapshot %0d"
        },
        value[3:0],
        value[4],
        value[6:5],
        value[31:16],
        value[63:32],
        value[95:64],
        value[127:96],
        value[159:128],
        value[175:160],
        value[199:184],
        value[223:208],
        $signed(
            value[183:176]
        ),
        $signed(
            value[207:200]
        ),
        $signed(
            value[231:224]
        ),
        value[239:232]
    );
  endfunction

  // Waits for the next unit of the acquisition ring and compares it with a result record
  task automatic check_acq_unit(input logic [AxiDataW-1:0] beat0, input logic [AxiDataW-1:0] beat1,
                                input longint unsigned limit_cycles);
    int unsigned new_units;
    int unsigned failures_before;
    longint unsigned waited = 0;
    logic [AxiDataW-1:0] unit[$];
    failures_before = acq_ring.failures;
    acq_ring.poll(new_units);
    while (acq_ring.units_pending() == 0 && waited < limit_cycles) begin
      repeat (1000) @(posedge clk);
      waited += 1000;
      acq_ring.poll(new_units);
    end
    if (acq_ring.failures != failures_before) begin
      board.fail($sformatf(
                 "acquisition ring framing: %0d failures", acq_ring.failures - failures_before));
    end
    if (acq_ring.units_pending() == 0) begin
      board.fail($sformatf("no acquisition result arrived within %0d cycles", limit_cycles));
      return;
    end
    acq_ring.take(unit);
    if (unit.size() != 2 || unit[0] !== beat0 || unit[1] !== beat1) begin
      board.fail($sformatf("acquisition result of %0d beats differs", unit.size()));
      if (unit.size() == 2) board.note({"seen     ", acq_fields({unit[1], unit[0]})});
      board.note({"expected ", acq_fields({beat1, beat0})});
    end else begin
      board.note({"acquisition result ", acq_fields({beat1, beat0})});
    end
  endtask

  // Snapshot ring polling, records against the model's candidates
  bit snap_polling = 1'b0;
  semaphore snap_lock = new(1);

  // The background poll and the script's waits share one reader, so they take turns
  task automatic poll_snapshots();
    int unsigned new_units;
    int unsigned failures_before;
    logic [AxiDataW-1:0] unit[$];
    snap_lock.get();
    failures_before = snap_ring.failures;
    snap_ring.poll(new_units);
    if (snap_ring.failures != failures_before) begin
      board.fail($sformatf(
                 "snapshot ring framing: %0d failures", snap_ring.failures - failures_before));
    end
    while (snap_ring.units_pending() != 0) begin
      snap_ring.take(unit);
      if (unit[0][3:0] != REC_SNAP) begin
        board.fail($sformatf("unit of type %0h in the snapshot ring", unit[0][3:0]));
        continue;
      end
      snap_check.check_record(unit);
    end
    snap_lock.put();
  endtask

  initial begin
    forever begin
      repeat (poll_interval) @(posedge clk);
      if (snap_polling && rst_n) poll_snapshots();
    end
  end

  task automatic wait_snapshots(input int unsigned count, input longint unsigned limit_cycles);
    longint unsigned waited = 0;
    poll_snapshots();
    while (snap_check.arrived() < count && waited < limit_cycles) begin
      repeat (1000) @(posedge clk);
      waited += 1000;
      poll_snapshots();
    end
    if (snap_check.arrived() < count) begin
      board.fail($sformatf(
                 "%0d of %0d snapshot records arrived in %0d cycles",
                 snap_check.arrived(),
                 count,
                 limit_cycles
                 ));
    end else begin
      board.note($sformatf("%0d snapshot records match the model", snap_check.arrived()));
    end
  endtask

  // Every request the model has arriving arrived, and the rest are the ring's drops
  task automatic end_snapshots(input int unsigned drops);
    bit [RegW-1:0] counted;
    poll_snapshots();
    apb.read('h300 + 'h40 * RING_SNAP + 'h20, counted);
    if (snap_check.missing() != 0) begin
      board.fail($sformatf("%0d snapshot records never arrived", snap_check.missing()));
    end
    if (snap_check.expected_drops() != drops || counted != drops) begin
      board.fail($sformatf(
                 "snapshot ring DROPS %0d, the model drops %0d of %0d requests",
                 counted,
                 snap_check.expected_drops(),
                 drops
                 ));
    end
    board.note($sformatf(
               "snapshot records: %0d arrived, %0d dropped and counted, %0d checked",
               snap_check.arrived(),
               counted,
               snap_check.checked
               ));
  endtask

  // The channel's stamp equals the block of the record of a request
  task automatic check_stamp(input int unsigned request, input int unsigned chan);
    bit [RegW-1:0] low;
    bit [RegW-1:0] high;
    longint unsigned stamp;
    apb.read('h10000 + 'h100 * chan + 'h08, low);
    apb.read('h10000 + 'h100 * chan + 'h0c, high);
    stamp = {high[6:0], low};
    if (snap_check.block_of(request) < 0 || stamp != longint'(snap_check.block_of(request))) begin
      board.fail($sformatf(
                 "channel %0d stamp %0d, record of request %0d has B_eff %0d",
                 chan,
                 stamp,
                 request,
                 snap_check.block_of(
                     request
                 )
                 ));
    end
  endtask

  // A sequencer request that must fail with the given SEQ_STATUS cause
  task automatic sequencer_refused(input int unsigned chan, input int unsigned kind,
                                   input int unsigned cause);
    bit [RegW-1:0] status;
    apb.write(RegSnapStatus, (1 << SnapDone) | (1 << SnapFailed));
    apb.write(RegSeqCmd, chan | (kind << 8));
    do begin
      repeat (16) @(posedge clk);
      apb.read(RegSnapStatus, status);
    end while (!status[SnapDone] && !status[SnapFailed]);
    apb.read(RegSeqStatus, status);
    board.note($sformatf("sequencer: channel %0d kind %0d status 0x%08h", chan, kind, status));
    if (!status[1] || status[4:2] != cause || status[22:16] != chan) begin
      board.fail($sformatf(
                 "request of kind %0d for channel %0d ended with SEQ_STATUS 0x%08h, expected cause %0d",
                 kind,
                 chan,
                 status,
                 cause
                 ));
    end
  endtask

  // Cycles from the acceptance of the search command to the acquisition
  // interrupt, which ACQ_ENABLE bit 0 must route from the done bit
  task automatic acq_speed(input longint unsigned target, input longint unsigned limit_cycles);
    localparam int unsigned RegAcqCmd = 'h600;
    localparam int unsigned RegAcqCycles = 'h658;
    longint unsigned start = 0;
    longint unsigned stop;
    bit [RegW-1:0] counted;
    if (irq_acq !== 1'b0) board.fail("acquisition interrupt high before the search");
    fork
      apb.write(RegAcqCmd, 32'h2);
      begin
        do @(posedge clk); while (!(psel && penable && pready && pwrite && paddr == RegAcqCmd));
        start = core_cycles;
      end
    join
    while (irq_acq !== 1'b1 && core_cycles - start < limit_cycles) @(posedge clk);
    stop = core_cycles;
    apb.read(RegAcqCycles, counted);
    $display(
        "acquisition speed: %0d core cycles from the search command to the interrupt, CYCLES %0d, target %0d",
        stop - start, counted, target);
    if (irq_acq !== 1'b1) begin
      board.fail($sformatf("no acquisition interrupt within %0d cycles", limit_cycles));
    end else if (stop - start > target || counted > target) begin
      board.fail($sformatf(
                 "search took %0d cycles (CYCLES %0d), above %0d", stop - start, counted, target));
    end
  endtask

  // Reconfiguration
  // A commit is written while the ring writer is early in the block before the
  // planned B_eff, after a delay in core cycles, and its stamp is checked.
  task automatic commit_at(input int unsigned chan, input bit [RegW-1:0] command,
                           input longint unsigned block, input int unsigned delay);
    bit [RegW-1:0] stamp_low;
    bit [RegW-1:0] stamp_high;
    int unsigned window;
    longint unsigned stamp;
    window = 'h10000 + 'h100 * chan;
    wait_block(block - 1, 0, 5);
    repeat (delay) @(posedge clk);
    apb.write(20'(window), command);
    apb.read(20'(window + 'h08), stamp_low);
    apb.read(20'(window + 'h0c), stamp_high);
    stamp = {stamp_high[6:0], stamp_low};
    board.note($sformatf(
               "commit 0x%0h of channel %0d, %0d cycles into the block, stamped B_eff %0d",
               command,
               chan,
               delay,
               stamp
               ));
    if (stamp != block) begin
      board.fail($sformatf(
                 "channel %0d commit stamped %0d, the script planned %0d", chan, stamp, block));
    end
  endtask

  // Bursts and commit acceptances by channel, seen at the scheduler's ports,
  // for placing a commit on the write-back of a dump burst
  longint unsigned burst_issue_cycle[NumChannels];
  longint unsigned burst_wb_cycle[NumChannels];
  logic [BlockW-1:0] burst_block[NumChannels];
  longint unsigned accept_cycle[NumChannels];

`ifndef LFG_GATE
  always @(posedge clk) begin
    if (dut.burst0.desc_valid && dut.burst0.desc_ready) begin
      burst_issue_cycle[dut.burst0.desc.chan] = core_cycles;
      burst_block[dut.burst0.desc.chan] = dut.burst0.desc.block;
    end
    if (dut.burst1.desc_valid && dut.burst1.desc_ready) begin
      burst_issue_cycle[dut.burst1.desc.chan] = core_cycles;
      burst_block[dut.burst1.desc.chan] = dut.burst1.desc.block;
    end
    if (dut.burst0.wb_valid) burst_wb_cycle[dut.burst0.wb.chan] = core_cycles;
    if (dut.burst1.wb_valid) burst_wb_cycle[dut.burst1.wb.chan] = core_cycles;
    if (dut.sched_rcfg.accept_valid) accept_cycle[dut.sched_rcfg.accept_chan] = core_cycles;
  end
`endif

  // Cycles from the start of a commit write to its acceptance, and from the
  // issue of a dump burst to its write-back, as the last commit on a dump saw
  longint unsigned commit_latency = 0;
  longint unsigned dump_burst_length  [NumChannels];

  // A commit stamped for block B whose acceptance lands on the write-back of
  // the burst of block B - 2, which holds the channel's dump. The write starts
  // the burst's length less the bus latency after the burst issues, both
  // taken from the last such commit, or from the burst before on the first.
  task automatic commit_on_dump(input int unsigned chan, input bit [RegW-1:0] command,
                                input longint unsigned block);
    bit [RegW-1:0] stamp_low;
    bit [RegW-1:0] stamp_high;
    int unsigned window;
    longint unsigned stamp;
    longint unsigned issued;
    longint unsigned length;
    longint unsigned start;
    longint unsigned landed;
    longint signed offset;
    int unsigned gap;
    window = 'h10000 + 'h100 * chan;
    if (!tick_before(
            longint'(burst_block[chan]) * SamplesPerBlock, (block - 2) * SamplesPerBlock
        )) begin
      board.fail($sformatf(
                 "channel %0d burst of block %0d issued before the commit", chan, block - 2));
      return;
    end
    length = burst_wb_cycle[chan] - burst_issue_cycle[chan];
    if (dump_burst_length[chan] != 0) length = dump_burst_length[chan];
    while (burst_block[chan] != BlockW'(block - 2)) @(posedge clk);
    issued = burst_issue_cycle[chan];
    while (core_cycles + commit_latency < issued + length) @(posedge clk);
    // No idle gap in front of the write, so that its latency stays the same
    gap = apb.gap_max;
    apb.gap_max = 0;
    start = core_cycles;
    apb.write(20'(window), command);
    apb.gap_max = gap;
    while (burst_wb_cycle[chan] <= issued || core_cycles < burst_wb_cycle[chan] + 8) @(posedge clk);
    landed = burst_wb_cycle[chan];
    dump_burst_length[chan] = landed - issued;
    if (accept_cycle[chan] >= start) commit_latency = accept_cycle[chan] - start;
    offset = longint'(accept_cycle[chan]) - longint'(landed);
    board.note($sformatf(
               "commit 0x%0h of channel %0d accepted %0d cycles after the write and %0d cycles from the dump write-back",
               command,
               chan,
               commit_latency,
               offset
               ));
    apb.read(20'(window + 'h08), stamp_low);
    apb.read(20'(window + 'h0c), stamp_high);
    stamp = {stamp_high[6:0], stamp_low};
    if (stamp != block) begin
      board.fail($sformatf(
                 "channel %0d commit stamped %0d, the script planned %0d", chan, stamp, block));
    end
  endtask

  // Core reset on an AXI event of the next burst, with a write in the first
  // cycle after the reset ends. Points follow the checker's burst states:
  // 0 address offered (the memory takes no address meanwhile), 1 address
  // accepted, 2 a beat other than the last taken, 3 the last beat taken (the
  // memory holds its response meanwhile).
  task automatic reset_on_axi(input int unsigned point, input int unsigned cycles,
                              input int unsigned address, input bit [RegW-1:0] value);
    localparam longint unsigned WaitLimit = 2_000_000;
    localparam int unsigned ResponseHold = 64;
    longint unsigned waited = 0;
    int unsigned resets_before;
    int unsigned aw_ready_pct;
    bit seen = 1'b0;
    aw_ready_pct = axi_mem.aw_ready_pct;
    polling = 1'b0;
    repeat (poll_interval) @(posedge clk);
    if (point == 0) axi_mem.aw_ready_pct = 0;
    if (point == 3) axi_mem.hold_responses(ResponseHold);
    resets_before = axi_check.resets_seen;
    while (!seen && waited < WaitLimit) begin
      @(posedge clk);
      waited++;
      case (point)
        0: seen = awvalid === 1'b1 && awready !== 1'b1;
        1: seen = awvalid === 1'b1 && awready === 1'b1;
        2: seen = wvalid === 1'b1 && wready === 1'b1 && wlast === 1'b0;
        default: seen = wvalid === 1'b1 && wready === 1'b1 && wlast === 1'b1;
      endcase
    end
    if (!seen) begin
      board.fail($sformatf("no AXI event of point %0d within %0d cycles", point, WaitLimit));
      return;
    end
    resets.core_reset_now(cycles);
    apb.write(20'(address), value);
    board.note($sformatf(
               "core reset on AXI point %0d after %0d cycles, write in the first cycle after it, %0d wait cycles",
               point,
               waited,
               apb.last_wait
               ));
    axi_mem.aw_ready_pct = aw_ready_pct;
    axi_mem.hold_responses(0);
    if (axi_check.resets_seen != resets_before + 1 || !axi_check.last_points[point]) begin
      board.fail($sformatf(
                 "the reset met the bus in states 0x%0h (%0d resets), not point %0d",
                 axi_check.last_points,
                 axi_check.resets_seen - resets_before,
                 point
                 ));
    end
  endtask

  // Interrupt outputs under a mask, in the order of the ports
  task automatic check_irq(input bit [5:0] expected, input bit [5:0] mask);
    bit [5:0] seen;
    seen = {irq_error, irq_time, irq_channel, irq_acq, irq_snapshot, irq_epoch};
    if ((seen & mask) !== (expected & mask)) begin
      board.fail($sformatf(
                 "interrupt outputs 0x%02h, expected 0x%02h under 0x%02h", seen, expected, mask));
    end
  endtask

  // Core clock held low for a number of sample clock cycles
  task automatic hold_clock(input longint unsigned smp_cycles);
    clk_held = 1'b1;
    repeat (smp_cycles) @(posedge smp_clk);
    clk_held = 1'b0;
    board.note($sformatf("core clock held for %0d sample clock cycles", smp_cycles));
  endtask

  // Gain ports and two-bit samples
  // Register reads that a test's compare step judges are written to reads.txt
  // with the sample being formed when the read ended.
  int reads_file = 0;

  task automatic wait_sample(input longint unsigned tick);
    while (!front_end.running || front_end.sample_index < tick) @(negedge smp_clk);
    @(posedge clk);
  endtask

  task automatic read_logged(input int unsigned address);
    bit [RegW-1:0] value;
    apb.read(20'(address), value);
    if (reads_file != 0) begin
      $fwrite(reads_file, "%05h %08h %0d\n", address, value, front_end.sample_index);
    end
    board.note($sformatf("read 0x%05h: 0x%08h", address, value));
  endtask

  task automatic end_gain_log();
    if (front_end.levels_loaded && front_end.unknown_gain_samples != 0) begin
      board.fail(
          $sformatf(
          "%0d samples quantized while a gain port was unknown", front_end.unknown_gain_samples));
    end
    board.note($sformatf("%0d gain port changes logged", front_end.gain_changes));
    if (front_end.log_file != 0) begin
      $fwrite(front_end.log_file, "end %0d %0d\n", front_end.running, front_end.sample_index);
      $fclose(front_end.log_file);
    end
    if (front_end.fraction_file != 0) $fclose(front_end.fraction_file);
    front_end.fraction_file = 0;
    if (reads_file != 0) $fclose(reads_file);
    front_end.log_file = 0;
    reads_file = 0;
  endtask

  task automatic record_output(input string path);
    obs_check.record_file = $fopen(path, "w");
    if (obs_check.record_file == 0) board.fail($sformatf("cannot write records to %s", path));
  endtask

  // Fields on a script line, counted here because Verilator's $sscanf returns -1 for a line with
  // fewer fields than its format
  function automatic int field_count(input string line);
    int fields = 0;
    bit in_field = 1'b0;
    for (int index = 0; index < line.len(); index++) begin
      if (line[index] inside {" ", "\t", "\n", "\r"}) begin
        in_field = 1'b0;
      end else if (!in_field) begin
        in_field = 1'b1;
        fields++;
      end
    end
    return (fields > 5) ? 5 : fields;
  endfunction

  task automatic run_script(input string path);
    int file;
    string line;
    string dir;
    int line_number = 0;
    dir = ".";
    void'($value$plusargs("CASE_DIR=%s", dir));
    front_end.load(dir);
    front_end.open_logs(dir);
    reads_file = $fopen({dir, "/reads.txt"}, "w");
    if (reads_file == 0) board.fail($sformatf("cannot write %s/reads.txt", dir));
    obs_check.load({dir, "/expect.txt"});
    snap_check.load({dir, "/snap_expect.txt"});
    file = $fopen({dir, "/", path}, "r");
    if (file == 0) $fatal(1, "cannot open script %s/%s", dir, path);
    while ($fgets(
        line, file
    )) begin
      string command;
      longint unsigned a;
      longint unsigned b;
      longint unsigned c;
      longint unsigned d;
      int count;
      line_number++;
      if (line.len() < 2 || line[0] == "#") continue;
      a = 0;
      b = 0;
      c = 0;
      d = 0;
      void'($sscanf(line, "%s %h %h %h %h", command, a, b, c, d));
      count = field_count(line);
      case (command)
        "I": resets.power_up();
        "W": apb.write(20'(a), 32'(b), (count > 3) ? 4'(c) : 4'hf);
        "E": apb.write_error(20'(a), 32'(b), (count > 3) ? 4'(c) : 4'hf);
        "R": apb.read_check(20'(a), 32'(b), (count > 3) ? 32'(c) : 32'hffff_ffff);
        "X": apb.read_error(20'(a));
        "G": apb.gap_max = int'(a);
        "T": wait_tick(a);
        "B": wait_block(a, int'(b), int'(c));
        "S": sequencer(int'(a), int'(b), c, int'(d));
        "O": begin
          obs_ring.setup(a, int'(b));
          polling = 1'b1;
        end
        "N": wait_records(a);
        "U": wait_units(int'(a), b);
        "C": begin
          polling = 1'b0;
          repeat (poll_interval) @(posedge clk);
          resets.core_reset(int'(a));
          repeat (b) @(posedge clk);
          apb.read_check(RegId, IdValue);
          board.note($sformatf(
                     "access %0d cycles after the core reset, %0d wait cycles", b, apb.last_wait));
        end
        "P": begin
          resets.sample_reset(int'(a));
          @(posedge clk);
          apb.read_check(RegId, IdValue);
          board.note($sformatf(
                     "access in the first core cycle after the sample reset, %0d wait cycles",
                     apb.last_wait
                     ));
        end
        "A": axi_mem.set_backpressure(int'(a), int'(b), int'(c));
        "L": axi_mem.stall(a);
        "V": axi_mem.error_at_address(a);
        "K": repeat (a) @(posedge clk);
        "Q": poll_rings();
        "Y": engine_report(int'(a));
        "Z": throughput_report(int'(a), int'(b));
        "M": board.note(line.substr(2, line.len() - 2));
        "D": acq_ring.setup(a, int'(b));
        "J": wait_register(int'(a), 32'(b), 32'(c), d);
        "F": begin
          logic [AxiDataW-1:0] beat0;
          logic [AxiDataW-1:0] beat1;
          void'($sscanf(line, "%s %h %h %h", command, beat0, beat1, a));
          check_acq_unit(beat0, beat1, a);
        end

        // Snapshot ring, snapshot records and acquisition timing
        "SO": begin
          snap_ring.setup(a, int'(b));
          snap_polling = 1'b1;
        end
        "SW": wait_snapshots(int'(a), b);
        "SE": end_snapshots(int'(a));
        "SK": check_stamp(int'(a), int'(b));
        "AS": acq_speed(a, b);
        "SR": sequencer_refused(int'(a), int'(b), int'(c));

        // Reconfiguration commands
        "CB": commit_at(int'(a), 32'(b), c, int'(d));
        "CW": commit_on_dump(int'(a), 32'(b), c);
        "RF": begin
          string name;
          void'($sscanf(line, "%s %s", command, name));
          record_output({dir, "/", name});
        end

        // Interrupt outputs and the core clock, for halts by overrun and by lost words
        "IQ": check_irq(6'(a), 6'(b));

        // Gain ports: a wait on the front end's own sample count, logged
        // reads, and each reset alone followed by a read in its first cycle
        "GT": wait_sample(a);
        "RD": read_logged(int'(a));
        "CG": begin
          polling = 1'b0;
          repeat (poll_interval) @(posedge clk);
          resets.core_reset(int'(a));
          apb.read_check(20'(b), 32'(c), (count > 4) ? 32'(d) : 32'hffff_ffff);
          board.note(
              $sformatf(
              "access in the first cycle after the core reset, %0d wait cycles", apb.last_wait));
        end
        "PG": begin
          resets.sample_reset(int'(a));
          @(posedge clk);
          apb.read_check(20'(b), 32'(c), (count > 4) ? 32'(d) : 32'hffff_ffff);
          board.note($sformatf(
                     "access in the first core cycle after the sample reset, %0d wait cycles",
                     apb.last_wait
                     ));
        end
        "CH": hold_clock(a);
        "XR": reset_on_axi(int'(a), int'(b), int'(c), 32'(d));
        "CK": begin
          clk_half = (a == 0) ? ClkHalf : ClkHalf * real'(a);
          board.note($sformatf("core clock period %0t", 2 * clk_half));
        end
        default: board.fail($sformatf("script line %0d not understood: %s", line_number, line));
      endcase
    end
    $fclose(file);
    end_gain_log();
    if (obs_check.checked < obs_check.expected_units()) begin
      board.fail($sformatf(
                 "script ended with %0d of %0d units checked",
                 obs_check.checked,
                 obs_check.expected_units()
                 ));
    end
  endtask

endmodule

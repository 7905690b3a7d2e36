// Measurement unit and time unit together: epoch grid, phase step and PPS output
//
// A behavioural ring writer follows the tick counter one word behind, as
// the sample input does, so the epoch fixes come from the measurement unit
// at their real time. The testbench keeps its own 80-bit grid with the phase
// step and checks every fix, every PPS pulse and every late report.
`timescale 1ns / 1ps
module lfg_tb_time_grid;
  import lfg_pkg::*;

  localparam longint unsigned TickMask = (64'd1 << TickW) - 1;
  localparam int unsigned Period1k = 40_920;
  localparam int unsigned StepMax = 20_460;
  localparam int unsigned FirstTick = 100_000;
  localparam int unsigned WriterLag = 6;
  localparam int unsigned SafeLead = 40;

  localparam logic [ApbAddrW-1:0] RegEpochCtrl = 'h400;
  localparam logic [ApbAddrW-1:0] RegEpochPeriod = 'h404;
  localparam logic [ApbAddrW-1:0] RegEpochFrac = 'h408;
  localparam logic [ApbAddrW-1:0] RegFirstLo = 'h40c;
  localparam logic [ApbAddrW-1:0] RegFirstHi = 'h410;
  localparam logic [ApbAddrW-1:0] RegGridStatus = 'h414;
  localparam logic [ApbAddrW-1:0] RegGridStep = 'h42c;
  localparam logic [ApbAddrW-1:0] RegPpsCtrl = 'h500;
  localparam logic [ApbAddrW-1:0] RegPpsOffset = 'h504;
  localparam logic [ApbAddrW-1:0] RegPpsWidth = 'h508;
  localparam logic [ApbAddrW-1:0] RegPpsEvery = 'h50c;
  localparam logic [ApbAddrW-1:0] RegPpsIndex = 'h510;
  localparam logic [ApbAddrW-1:0] RegPpsOutCount = 'h52c;

  localparam int unsigned GridStepPending = 3;
  localparam int unsigned GridStopped = 2;

  logic              clk;
  logic              smp_clk;
  logic              rst_n;
  logic              smp_rst_raw;
  logic [ TickW-1:0] tick;
  logic              pps_out;
  logic              fix_valid;
  logic [EpochW-1:0] fix_index;
  logic [ TickW-1:0] fix_tick;
  logic [      31:0] time_irq_set;
  logic [      31:0] epoch_irq_set;
  logic [      31:0] snap_irq_set;

  lfg_ring_status_if status ();
  lfg_latch_if latch ();
  lfg_epoch_if epoch ();
  lfg_ctx_if ctx ();
  lfg_seek_if seek ();
  lfg_loop_init_if init ();
  lfg_bank_if bank ();
  lfg_rec_if obs_rec ();
  lfg_rec_if snap_rec ();
  lfg_loop_image_if loop_image ();
  lfg_rcfg_seq_if rcfg ();
  lfg_handover_if handover ();
  lfg_reg_if meas_bus ();
  lfg_reg_if time_bus ();

  lfg_meas u_meas (
      .clk            (clk),
      .rst_n          (rst_n),
      .status         (status),
      .latch          (latch),
      .epoch          (epoch),
      .ctx            (ctx),
      .seek           (seek),
      .init           (init),
      .image          (loop_image),
      .rcfg           (rcfg),
      .handover       (handover),
      .bank           (bank),
      .obs_rec        (obs_rec),
      .snap_rec       (snap_rec),
      .reg_bus        (meas_bus),
      .epoch_irq_set  (epoch_irq_set),
      .snap_irq_set   (snap_irq_set),
      .epoch_fix_valid(fix_valid),
      .epoch_fix_index(fix_index),
      .epoch_fix_tick (fix_tick)
  );

  lfg_time u_time (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_clk        (smp_clk),
      .smp_rst_n      (smp_rst_raw),
      .smp_tick       (tick),
      .pps_in         (1'b0),
      .pps_out        (pps_out),
      .status         (status),
      .epoch_fix_valid(fix_valid),
      .epoch_fix_index(fix_index),
      .epoch_fix_tick (fix_tick),
      .reg_bus        (time_bus),
      .time_irq_set   (time_irq_set)
  );

  lfg_tb_reg_master u_meas_master (
      .clk(clk),
      .bus(meas_bus)
  );

  lfg_tb_reg_master u_time_master (
      .clk(clk),
      .bus(time_bus)
  );

  lfg_tb_watchdog u_watchdog (.clk(clk));

  int unsigned errors = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  initial clk = 1'b0;
  always #1.111 clk = !clk;

  initial smp_clk = 1'b0;
  always #12.219 smp_clk = !smp_clk;

  // No channels, no sequencer traffic, and a DMA that takes every epoch
  assign latch.valid          = 1'b0;
  assign latch.obs            = '0;
  assign epoch.member         = '0;
  assign epoch.halt_valid     = 1'b0;
  assign epoch.halt_chan      = '0;
  assign ctx.stamp_ack        = 1'b0;
  assign ctx.stamp_err        = 1'b0;
  assign ctx.stamp_block      = '0;
  assign ctx.rd_valid         = 1'b0;
  assign ctx.rd_state         = '0;
  assign ctx.rd_words         = '0;
  assign ctx.wr_ack           = 1'b0;
  assign seek.req_ready       = 1'b0;
  assign seek.rsp_valid       = 1'b0;
  assign seek.rsp_base        = '0;
  assign seek.rsp_err         = 1'b0;
  assign init.ack             = 1'b0;
  assign ctx.rd_status        = '0;
  assign loop_image.valid     = 1'b0;
  assign loop_image.image     = '0;
  assign rcfg.req             = 1'b0;
  assign rcfg.kind            = RSEQ_SOFT_SNAP;
  assign rcfg.chan            = '0;
  assign rcfg.slot            = '0;
  assign rcfg.to_ring         = 1'b0;
  assign rcfg.block           = '0;
  assign rcfg.bank            = 1'b0;
  assign rcfg.cancel          = 1'b0;
  assign rcfg.cancel_chan     = '0;
  assign handover.req         = 1'b0;
  assign handover.chan        = '0;
  assign handover.src_tick    = '0;
  assign handover.chip        = '0;
  assign handover.code_frac   = '0;
  assign handover.period      = '0;
  assign handover.words       = '0;
  assign bank.active          = '0;
  assign bank.flip_valid      = 1'b0;
  assign bank.flip_chan       = '0;
  assign obs_rec.unit_ready   = 1'b1;
  assign obs_rec.unit_accept  = 1'b1;
  assign obs_rec.beat_ready   = 1'b1;
  assign snap_rec.unit_ready  = 1'b1;
  assign snap_rec.unit_accept = 1'b1;
  assign snap_rec.beat_ready  = 1'b1;

  // Tick counter behind its own copy of the reset synchronizer
  logic smp_meta;
  logic smp_sync;

  always @(posedge smp_clk) begin
    smp_meta <= smp_rst_raw;
    smp_sync <= smp_meta;
    tick     <= smp_sync ? TickW'(tick + 1) : '0;
  end

  // Ring writer: each word is written a few core cycles after its last tick
  longint unsigned words_pushed = 0;
  longint unsigned words_written = 0;
  int unsigned     writer_wait = 0;

  always @(posedge smp_clk) begin
    if (smp_sync && tick[5:0] == 6'd63) words_pushed++;
  end

  assign status.time_valid = 1'b1;
  assign status.blk_done   = 1'b0;
  assign status.blk_num    = '0;
  assign status.blk_slot   = '0;
  assign status.band_lost  = '0;

  always @(posedge clk) begin
    status.word_done <= 1'b0;
    if (!rst_n) begin
      words_written = words_pushed;
      status.wr_tick <= TickW'(words_pushed * SamplesPerWord);
      writer_wait = 0;
    end else if (words_written < words_pushed) begin
      writer_wait++;
      if (writer_wait == WriterLag) begin
        writer_wait = 0;
        words_written++;
        status.word_done <= 1'b1;
        status.wr_tick   <= TickW'(words_written * SamplesPerWord);
      end
    end
  end

  // Reference grid with the phase step
  logic            [79:0] grid_x;
  int unsigned            grid_index;
  int signed              step_pending;
  bit                     step_armed = 1'b0;
  int unsigned            fixes_seen = 0;
  int signed              pps_offset;
  int unsigned            pps_width;
  longint unsigned        expect_q          [$];
  int unsigned            expect_late = 0;
  int unsigned            expect_fired = 0;
  int unsigned            set_late = 0;
  int unsigned            set_fired = 0;

  always @(posedge clk) begin
    if (rst_n && fix_valid) begin
      logic            [79:0] next_x;
      longint unsigned        target;
      longint signed          lead;
      fixes_seen++;
      if (fixes_seen > 1) begin
        next_x = grid_x + {16'h0, 32'(Period1k), 32'h0} + {48'h0, 32'h4000_0000};
        if (step_armed) begin
          next_x = next_x + {{16{step_pending[31]}}, step_pending, 32'h0};
          step_armed = 1'b0;
        end
        grid_x = next_x;
        grid_index++;
      end
      if (fix_index != grid_index || fix_tick != grid_x[79:32]) begin
        fail($sformatf(
             "fix of epoch %0d at tick %0d, expected epoch %0d at %0d",
             fix_index,
             fix_tick,
             grid_index,
             grid_x[79:32]
             ));
      end
      target = (longint'(grid_x[79:32]) + longint'(pps_offset)) & TickMask;
      lead   = longint'((target - tick) << (64 - TickW)) >>> (64 - TickW);
      if (lead <= 0) begin
        expect_late++;
        $display("epoch %0d: target %0d late by %0d", fix_index, target, -lead);
      end else begin
        if (lead < SafeLead) fail("scenario: target too close to call");
        expect_q.push_back(target);
        expect_fired++;
        $display("epoch %0d: target %0d, %0d ticks ahead", fix_index, target, lead);
      end
    end
    if (rst_n) begin
      if (time_irq_set[1]) set_late++;
      if (time_irq_set[2]) set_fired++;
    end
  end

  // Pulses
  bit          pulse_high = 1'b0;
  int unsigned pulse_cycles;

  always @(posedge smp_clk) begin
    if (pps_out === 1'b1 && !pulse_high) begin
      pulse_high   = 1'b1;
      pulse_cycles = 1;
      if (expect_q.size() == 0) begin
        fail($sformatf("unexpected PPS pulse at tick %0d", tick));
      end else if (tick != TickW'(expect_q[0])) begin
        fail($sformatf("PPS pulse at tick %0d, expected %0d", tick, expect_q[0]));
        void'(expect_q.pop_front());
      end else begin
        $display("pulse at tick %0d as expected", tick);
        void'(expect_q.pop_front());
      end
    end else if (pps_out === 1'b1) begin
      pulse_cycles++;
    end else if (pulse_high) begin
      pulse_high = 1'b0;
      if (pulse_cycles != pps_width) fail($sformatf("pulse %0d ticks wide", pulse_cycles));
    end
  end

  // Register access
  task automatic write_reg(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0);
    bit          err;
    logic [31:0] unused;
    if (addr < 'h500) u_meas_master.write(addr, data, err);
    else u_time_master.write(addr, data, err);
    if (err != expect_err) begin
      fail($sformatf(
           "write of 0x%08h to 0x%05h: error %0b, expected %0b", data, addr, err, expect_err));
    end
  endtask

  task automatic check_reg(input logic [ApbAddrW-1:0] addr, input logic [31:0] mask,
                           input logic [31:0] expected);
    bit          err;
    logic [31:0] data;
    if (addr < 'h500) u_meas_master.read(addr, data, err);
    else u_time_master.read(addr, data, err);
    if (err || (data & mask) != expected) begin
      fail($sformatf("0x%05h reads 0x%08h, expected 0x%08h under 0x%08h", addr, data, expected, mask
           ));
    end
  endtask

  task automatic wait_fixes(input int unsigned count);
    int unsigned goal;
    goal = fixes_seen + count;
    while (fixes_seen < goal) @(posedge clk);
  endtask

  // A step written right after a fix applies to the next one
  task automatic step_grid(input int signed step);
    wait_fixes(1);
    write_reg(RegGridStep, step);
    step_pending = step;
    step_armed   = 1'b1;
    check_reg(RegGridStatus, 1 << GridStepPending, 1 << GridStepPending);
    write_reg(RegGridStep, 5, 1'b1);
    check_reg(RegGridStep, 32'hffff, 32'(step) & 32'hffff);
  endtask

  initial begin
    rst_n            = 1'b0;
    smp_rst_raw      = 1'b0;
    status.time_lost = 1'b0;
    pps_offset       = -30_000;
    pps_width        = 25;
    repeat (6) @(posedge smp_clk);
    #2 smp_rst_raw = 1'b1;
    repeat (40) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    // Step register limits
    check_reg(RegGridStep, 32'hffff_ffff, 0);
    write_reg(RegGridStep, StepMax + 1, 1'b1);
    write_reg(RegGridStep, -int'(StepMax) - 1, 1'b1);
    write_reg(RegGridStep, 32'h0001_0000, 1'b0);
    check_reg(RegGridStatus, 1 << GridStepPending, 1 << GridStepPending);
    write_reg(RegGridStep, 0, 1'b1);

    // The step pending from the limit check is zero, so the grid is not moved
    step_pending = 0;
    step_armed   = 1'b1;

    // Grid at 1 kHz plus a quarter tick, PPS at every epoch 30,000 ticks early
    write_reg(RegEpochPeriod, Period1k);
    write_reg(RegEpochFrac, 32'h4000_0000);
    write_reg(RegFirstLo, FirstTick);
    write_reg(RegFirstHi, 0);
    write_reg(RegPpsOffset, pps_offset);
    write_reg(RegPpsWidth, pps_width);
    write_reg(RegPpsEvery, 1);
    write_reg(RegPpsIndex, 0);
    write_reg(RegPpsCtrl, 1);
    grid_x     = {48'(FirstTick), 32'h0};
    grid_index = 0;
    write_reg(RegEpochCtrl, 1);

    // The zero step is taken at the first reach, then steps both ways. The
    // shortest interval leaves too little lead for this offset, so that
    // epoch's pulse is reported late.
    wait_fixes(3);
    check_reg(RegGridStatus, 1 << GridStepPending, 0);
    step_grid(StepMax);
    wait_fixes(1);
    step_grid(-int'(StepMax));
    wait_fixes(1);
    step_grid(-1234);
    wait_fixes(2);

    // Time lost cancels a pending step and stops the grid and the output
    write_reg(RegGridStep, 77);
    while (expect_q.size() > 0 || pulse_high) @(posedge smp_clk);
    repeat (40) @(posedge smp_clk);
    @(posedge clk);
    status.time_lost <= 1'b1;
    @(posedge clk);
    status.time_lost <= 1'b0;
    repeat (20) @(posedge clk);
    check_reg(RegGridStatus, (1 << GridStepPending) | (1 << GridStopped), 1 << GridStopped);
    check_reg(RegPpsCtrl, 32'h1, 0);
    repeat (50_000) @(posedge clk);

    if (expect_q.size() != 0) fail($sformatf("%0d pulses missing", expect_q.size()));
    if (set_fired != expect_fired)
      fail($sformatf("%0d fired, expected %0d", set_fired, expect_fired));
    if (set_late != expect_late) fail($sformatf("%0d late, expected %0d", set_late, expect_late));
    if (expect_late == 0) fail("scenario: no late target");
    check_reg(RegPpsOutCount, 32'hffff_ffff, expect_fired);

    if (errors == 0 && u_meas_master.errors == 0 && u_time_master.errors == 0) begin
      $display("TEST PASSED: grid step, %0d epochs fixed, %0d pulses, %0d late", fixes_seen,
               expect_fired, expect_late);
    end else begin
      $display("TEST FAILED: grid step, %0d errors", errors);
    end
    $finish;
  end

endmodule

// Directed and random test of the loop processor against small references
module lfg_tb_loop_proc;
  import lfg_pkg::*;

  localparam int unsigned Window = 32'h10000;
  localparam real Pi = 3.14159265358979;
  localparam int unsigned Watchdog = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #1 clk = !clk;

  lfg_evt_if evt0 ();
  lfg_evt_if evt1 ();
  lfg_loop_upd_if upd ();
  lfg_latch_if latch ();
  lfg_loop_init_if init ();
  lfg_loop_image_if image ();
  lfg_guard_if guard ();
  lfg_integ_if integ ();
  lfg_bank_if bank ();
  lfg_reg_if regs ();
  logic             lock_lost_valid;
  logic [ChanW-1:0] lock_lost_chan;

  lfg_loop_proc u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .evt0           (evt0),
      .evt1           (evt1),
      .upd            (upd),
      .latch          (latch),
      .init           (init),
      .image          (image),
      .guard          (guard),
      .integ          (integ),
      .bank           (bank),
      .reg_bus        (regs),
      .lock_lost_valid(lock_lost_valid),
      .lock_lost_chan (lock_lost_chan)
  );

  // Watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  // Observed outputs
  logic [FreqW-1:0] last_car              [NumChannels];
  logic [FreqW-1:0] last_code             [NumChannels];
  int               upd_count             [NumChannels];
  int               retire_count;
  int               latch_count;
  int               outstanding           [NumChannels];
  obs_t             last_obs;
  int               last_dump_retire_cycle[NumChannels];
  int               cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && upd.upd_valid) begin
      last_car[upd.upd.chan]  <= upd.upd.words.car_fw;
      last_code[upd.upd.chan] <= upd.upd.words.code_fw;
      upd_count[upd.upd.chan] <= upd_count[upd.upd.chan] + 1;
    end
    if (rst_n && upd.retire_valid) begin
      retire_count <= retire_count + 1;
      outstanding[upd.retire_chan] <= outstanding[upd.retire_chan] - 1;
      if (!latch.valid) last_dump_retire_cycle[upd.retire_chan] <= cycle;
    end
    if (rst_n && latch.valid) begin
      latch_count <= latch_count + 1;
      last_obs <= latch.obs;
    end
  end

  // Drivers
  task automatic idle_inputs();
    evt0.valid = 1'b0;
    evt1.valid = 1'b0;
    evt0.evt = '0;
    evt1.evt = '0;
    init.req = 1'b0;
    init.chan = '0;
    init.words = '0;
    init.full = 1'b0;
    init.image = '0;
    image.req = 1'b0;
    image.chan = '0;
    integ.req = 1'b0;
    integ.chan = '0;
    bank.active = '0;
    bank.flip_valid = 1'b0;
    bank.flip_chan = '0;
    bank.copy_valid = 1'b0;
    bank.copy_chan = '0;
    bank.lock = '0;
    regs.req = 1'b0;
    regs.write = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
  endtask

  task automatic reg_access(input logic write, input int unsigned chan, input int unsigned offset,
                            input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    regs.req   = 1'b1;
    regs.write = write;
    regs.addr  = ApbAddrW'(Window + 32'h100 * chan + offset);
    regs.wdata = wdata;
    regs.wstrb = 4'hf;
    do @(posedge clk); while (!regs.ack);
    rdata = regs.rdata;
    err   = regs.err;
    @(negedge clk);
    regs.req = 1'b0;
  endtask

  task automatic reg_write(input int unsigned chan, input int unsigned offset,
                           input logic [31:0] wdata, input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic        err;
    reg_access(1'b1, chan, offset, wdata, rdata, err);
    if (err !== expect_err) begin
      $error("write ch %0d off %h data %h: err %b, expected %b", chan, offset, wdata, err,
             expect_err);
      errors++;
    end
  endtask

  task automatic reg_check(input int unsigned chan, input int unsigned offset,
                           input logic [31:0] expected, input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic        err;
    reg_access(1'b0, chan, offset, '0, rdata, err);
    if (err !== expect_err || (!expect_err && rdata !== expected)) begin
      $error("read ch %0d off %h: %h err %b, expected %h err %b", chan, offset, rdata, err,
             expected, expect_err);
      errors++;
    end
  endtask

  task automatic loop_init(input int unsigned chan, input logic [31:0] car,
                           input logic [31:0] code);
    @(negedge clk);
    init.req   = 1'b1;
    init.chan  = ChanW'(chan);
    init.words = '{car_fw: car, code_fw: code};
    do @(posedge clk); while (!init.ack);
    @(negedge clk);
    init.req = 1'b0;
  endtask

  function automatic evt_t make_dump(input int unsigned chan, input logic [31:0] period,
                                     input int i_prompt, input int q_prompt, input int i_early = 0,
                                     input int i_late = 0);
    evt_t evt;
    evt = '0;
    evt.kind = EVT_DUMP;
    evt.chan = ChanW'(chan);
    evt.bank = 1'b1;
    evt.p.dump.period = period;
    evt.p.dump.partial = 1'b0;
    evt.p.dump.sums[2*TAP_P] = AccW'(i_prompt);
    evt.p.dump.sums[2*TAP_P+1] = AccW'(q_prompt);
    evt.p.dump.sums[2*TAP_E] = AccW'(i_early);
    evt.p.dump.sums[2*TAP_L] = AccW'(i_late);
    return evt;
  endfunction

  function automatic evt_t make_latch(input int unsigned chan, input logic [31:0] tag);
    evt_t evt;
    evt = '0;
    evt.kind = EVT_LATCH;
    evt.chan = ChanW'(chan);
    evt.bank = 1'b1;
    evt.p.latch.core.epoch = tag;
    return evt;
  endfunction

  task automatic send(input int engine, input evt_t evt);
    @(negedge clk);
    if (engine == 0) begin
      evt0.valid = 1'b1;
      evt0.evt   = evt;
    end else begin
      evt1.valid = 1'b1;
      evt1.evt   = evt;
    end
    outstanding[evt.chan]++;
    @(negedge clk);
    evt0.valid = 1'b0;
    evt1.valid = 1'b0;
  endtask

  task automatic wait_idle(input int unsigned chan);
    int guard = 0;
    while (outstanding[chan] != 0 && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    repeat (2) @(posedge clk);
  endtask

  // Reference angle in 2^-16 cycle, floor as the design rounds
  function automatic int ref_angle(input int i_val, input int q_val, input logic pilot);
    real angle;
    angle = $atan2(real'(q_val), real'(i_val)) / (2.0 * Pi);
    if (!pilot) begin
      if (angle > 0.25) angle -= 0.5;
      if (angle <= -0.25) angle += 0.5;
    end
    return int'($floor(angle * 65536.0));
  endfunction

  // CORDIC phase error through a first-order loop with unit gain
  task automatic check_angles(input int unsigned chan, input logic pilot, input int count);
    logic [31:0] car0 = 32'h0100_0000;
    int          amplitude = 200000;
    loop_init(chan, car0, 32'h0666_6666);
    reg_write(chan, 'h80, pilot ? 32'h0505 : 32'h0501);
    reg_write(chan, 'h88, 32'h0000_0100);
    send(0, make_dump(chan, 0, amplitude, 0));
    wait_idle(chan);
    for (int n = 0; n < count; n++) begin
      real phi;
      int  i_val;
      int  q_val;
      int  expected;
      int  seen;
      int  updates_before;
      phi = 2.0 * Pi * (real'($urandom_range(0, 99999)) / 100000.0 - 0.5);
      i_val = int'(amplitude * $cos(phi));
      q_val = int'(amplitude * $sin(phi));
      updates_before = upd_count[chan];
      send(n % 2, make_dump(chan, 32'(n + 1), i_val, q_val));
      wait_idle(chan);
      expected = ref_angle(i_val, q_val, pilot);
      seen = int'($signed(last_car[chan] - car0));
      if (upd_count[chan] != updates_before + 1) begin
        $error("ch %0d: no loop update for a complete integration", chan);
        errors++;
      end else if (seen - expected > 2 || expected - seen > 2) begin
        $error("ch %0d angle (%0d, %0d): seen %0d expected %0d", chan, i_val, q_val, seen,
               expected);
        errors++;
      end
    end
  endtask

  // Integrator saturation on a second-order loop
  task automatic check_saturation(input int unsigned chan, input logic positive);
    logic [31:0] car0;
    int          q_val;
    car0  = positive ? 32'h7f00_0000 : 32'h8100_0000;
    q_val = positive ? 150000 : -150000;
    loop_init(chan, car0, 32'h0666_6666);
    reg_write(chan, 'h80, 32'h0506);
    reg_write(chan, 'h8c, 32'h0000_ffff);
    for (int n = 0; n < 12; n++) begin
      send(0, make_dump(chan, 32'(n), 100000, q_val));
      wait_idle(chan);
    end
    if (last_car[chan] !== (positive ? 32'h7fff_ffff : 32'h8000_0000)) begin
      $error("ch %0d saturation: carrier word %h", chan, last_car[chan]);
      errors++;
    end
  endtask

  // A dump and a latch of one channel back to back
  task automatic check_order(input int unsigned chan);
    int dump_retire;
    loop_init(chan, 32'h0, 32'h0666_6666);
    reg_write(chan, 'h80, 32'h0501);
    send(0, make_dump(chan, 0, 1000, 10));
    wait_idle(chan);
    @(negedge clk);
    evt0.valid = 1'b1;
    evt0.evt   = make_dump(chan, 1, 54321, -77);
    outstanding[chan]++;
    @(negedge clk);
    evt0.evt = make_latch(chan, 32'hcafe_0001);
    outstanding[chan]++;
    @(negedge clk);
    evt0.valid = 1'b0;
    wait_idle(chan);
    dump_retire = last_dump_retire_cycle[chan];
    if (last_obs.core.epoch !== 32'hcafe_0001 || $signed(
            last_obs.prompt_i
        ) != 54321 || $signed(
            last_obs.prompt_q
        ) != -77 || last_obs.chan != ChanW'(chan)) begin
      $error("latch after dump: chan %0d tag %h prompt %0d %0d", last_obs.chan,
             last_obs.core.epoch, $signed(last_obs.prompt_i), $signed(last_obs.prompt_q));
      errors++;
    end
    if (dump_retire == 0) begin
      $error("dump of ch %0d never retired", chan);
      errors++;
    end
  endtask

  // Four events per 64 cycles on rotating channels
  task automatic traffic(input int bursts, input int first_chan, input int chans);
    int sent = 0;
    int start_retire = retire_count;
    int start_latch = latch_count;
    int latches = 0;
    for (int c = first_chan; c < first_chan + chans; c++) begin
      loop_init(c, 32'h0010_0000 * c, 32'h0666_6666);
    end
    for (int b = 0; b < bursts; b++) begin
      fork
        begin
          int c0 = first_chan + ((2 * b) % chans);
          if (outstanding[c0] == 0) begin
            @(negedge clk);
            evt0.valid = 1'b1;
            evt0.evt   = make_dump(c0, 32'(b), $urandom_range(0, 4000), 100);
            outstanding[c0]++;
            @(negedge clk);
            evt0.evt = make_latch(c0, 32'(b));
            outstanding[c0]++;
            @(negedge clk);
            evt0.valid = 1'b0;
            sent += 2;
            latches++;
          end
        end
        begin
          int c1 = first_chan + ((2 * b + 1) % chans);
          repeat ($urandom_range(0, 8)) @(negedge clk);
          if (outstanding[c1] == 0) begin
            @(negedge clk);
            evt1.valid = 1'b1;
            evt1.evt   = make_dump(c1, 32'(b), 3000, -200);
            outstanding[c1]++;
            @(negedge clk);
            evt1.evt = make_latch(c1, 32'(b));
            outstanding[c1]++;
            @(negedge clk);
            evt1.valid = 1'b0;
            sent += 2;
            latches++;
          end
        end
      join
      repeat (58) @(negedge clk);
    end
    repeat (100) @(posedge clk);
    if (retire_count - start_retire != sent || latch_count - start_latch != latches) begin
      $error("traffic: sent %0d events (%0d latches), retired %0d (%0d latches)", sent, latches,
             retire_count - start_retire, latch_count - start_latch);
      errors++;
    end
    $display("traffic: %0d events, %0d retired", sent, retire_count - start_retire);
  endtask

  initial begin
    idle_inputs();
    retire_count = 0;
    latch_count  = 0;
    for (int c = 0; c < NumChannels; c++) begin
      outstanding[c] = 0;
      upd_count[c] = 0;
      last_dump_retire_cycle[c] = 0;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Register access in the first cycle after reset, reset values, legality
    reg_check(0, 'h80, 32'h0000_0502);
    reg_check(1, 'hac, 32'h1000_0800);
    reg_write(1, 'h80, 32'h0000_0000, 1'b1);
    reg_write(1, 'h80, 32'h0000_0341, 1'b1);
    reg_write(1, 'hc0, 32'h0, 1'b1);
    reg_check(1, 'hc4, 32'h0, 1'b1);
    reg_write(1, 'ha4, 32'h0007_0000, 1'b1);
    reg_write(1, 'h94, 32'h001f_ffff);
    reg_check(1, 'h94, 32'h001f_ffff);

    check_angles(1, 1'b1, 200);
    check_angles(2, 1'b0, 200);
    check_saturation(3, 1'b1);
    check_saturation(4, 1'b0);
    check_order(5);
    traffic(400, 6, 8);

    // Reset in the middle of traffic, then an access right after it
    fork
      traffic(20, 6, 8);
      begin
        repeat (300) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    join_any
    disable fork;
    idle_inputs();
    for (int c = 0; c < NumChannels; c++) outstanding[c] = 0;
    reg_check(2, 'h80, 32'h0000_0502);
    check_order(5);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("loop processor test failed");
    end
    $finish;
  end

endmodule

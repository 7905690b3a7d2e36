// Chip windows on both engine ports against the reference, with register traffic and a reset
module lfg_tb_code_gen_window;
  import lfg_pkg::*;
  import lfg_tb_code_ref_pkg::*;

  localparam int unsigned Watchdog = 3_000_000;
  localparam int unsigned ResponseLimit = 32;
  localparam int unsigned TestChannels = 12;
  localparam int unsigned Ports = 2;
  localparam int unsigned ShadowWriteFirst = 6;
  localparam int unsigned AdvanceMax = 136;
  localparam int unsigned ScratchFirst = 900;
  localparam int unsigned ScratchWords = 80;

  typedef struct {
    ref_state_t           base;
    int unsigned          advance;
    int unsigned          accept_cycle;
    int unsigned          chan;
    bit [WindowChips-1:0] chips;
    bit                   wrap;
    int unsigned          wrap_off;
    ref_state_t           next;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  lfg_chip_if chip0 ();
  lfg_chip_if chip1 ();
  lfg_seek_if seek ();
  lfg_fill_if fill ();
  lfg_bank_if bank ();
  lfg_reg_if reg_bus ();

  lfg_tb_code_gen_bench #(
      .Watchdog(Watchdog)
  ) bench (
      .clk    (clk),
      .rst_n  (rst_n),
      .chip0  (chip0),
      .chip1  (chip1),
      .seek   (seek),
      .fill   (fill),
      .bank   (bank),
      .reg_bus(reg_bus)
  );

  virtual lfg_chip_if ports[Ports];
  ref_cfg_t active_cfg[TestChannels];
  ref_cfg_t shadow_cfg[TestChannels];
  expect_t pending[Ports][$];
  ref_state_t track[Ports][TestChannels];
  bit track_valid[Ports][TestChannels];
  int unsigned checked[Ports];
  int unsigned max_latency = 0;
  bit stop_traffic = 1'b0;
  bit defaults_only = 1'b0;
  bit requesting[Ports] = '{default: 1'b0};

  // The simulator seeds every process from its place in this module, so these four stay ahead of
  // the stimulus. Moving one changes the random draws of every seed.
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  initial begin
    ports[0] = chip0;
    ports[1] = chip1;
    bench.idle();
  end
  always @(posedge clk) bench.watchdog(cycle);


  // Register helpers
  task automatic reg_check(input bit [ApbAddrW-1:0] addr, input bit [31:0] expected);
    bit err;
    bit [31:0] value;
    bench.u_master.read(addr, value, err);
    if (err || (value !== expected)) begin
      bench.fail($sformatf(
                 "read 0x%05h: 0x%08h err %0b, expected 0x%08h", addr, value, err, expected));
    end
  endtask

  task automatic flip(input int unsigned chan);
    @(posedge clk);
    bank.active[chan] <= ~bank.active[chan];
    bank.flip_valid <= 1'b1;
    bank.flip_chan <= ChanW'(chan);
    bank.copy_valid <= 1'b1;
    bank.copy_chan <= ChanW'(chan);
    @(posedge clk);
    bank.flip_valid <= 1'b0;
    bank.copy_valid <= 1'b0;
  endtask

  // Codes under test
  function automatic void set_codes();
    ref_cfg_t cfg;
    // GPS-like C/A, PRN 1
    cfg = ref_default_cfg();
    cfg.combine = 1;
    cfg.fb_a = 'h204;
    cfg.out_a = 'h200;
    cfg.seed_a = 'h3ff;
    cfg.fb_b = 'h3a6;
    cfg.out_b = 'h022;
    cfg.seed_b = 'h3ff;
    active_cfg[0] = cfg;
    // PRN 7 with a 20-bit secondary code
    cfg.out_b = 'h081;
    cfg.sec_len = 20;
    cfg.sec_code = 128'h4d4a8;
    active_cfg[1] = cfg;
    // L5-like: 13-stage registers, A reset at 8,190, code 10,230, 10-bit secondary
    cfg = ref_default_cfg();
    cfg.combine = 1;
    cfg.code_len = 10230;
    cfg.fb_a = 'h1b00;
    cfg.out_a = 'h1000;
    cfg.seed_a = 'h1fff;
    cfg.reset_a = 8190;
    cfg.fb_b = 'h18ed;
    cfg.out_b = 'h1000;
    cfg.seed_b = 'h0b5a;
    cfg.reset_b = 'h3fff;
    cfg.sec_len = 10;
    cfg.sec_code = 128'b1010110000;
    active_cfg[2] = cfg;
    // Degree 14, Galois, B reloading on the period end, 100-bit secondary
    cfg = ref_default_cfg();
    cfg.combine = 1;
    cfg.galois_a = 1;
    cfg.galois_b = 1;
    cfg.code_len = 10230;
    cfg.fb_a = 'h2b71;
    cfg.out_a = 'h0001;
    cfg.seed_a = 'h1234;
    cfg.reset_a = 5000;
    cfg.fb_b = 'h3c05;
    cfg.out_b = 'h2401;
    cfg.seed_b = 'h3001;
    cfg.reset_b = 10230;
    cfg.sec_len = 100;
    cfg.sec_code = {28'd0, $urandom, $urandom, $urandom, $urandom};
    active_cfg[3] = cfg;
    // Memory codes
    cfg = ref_default_cfg();
    cfg.memory = 1;
    cfg.mem_base = 0;
    cfg.sec_len = 4;
    cfg.sec_code = 128'b1011;
    active_cfg[4] = cfg;
    cfg.mem_base = 100;
    cfg.code_len = 4092;
    cfg.sec_len = 25;
    cfg.sec_code = 128'h1_5a_c3_e1;
    active_cfg[5] = cfg;
    cfg.mem_base = 984;
    cfg.code_len = 10230;
    cfg.sec_len = 1;
    cfg.sec_code = 128'b1;
    active_cfg[6] = cfg;
    // Short reset lengths
    cfg = ref_default_cfg();
    cfg.combine = 1;
    cfg.galois_a = 1;
    cfg.code_len = 2000;
    cfg.fb_a = 'h2003;
    cfg.out_a = 'h0101;
    cfg.seed_a = 'h0fff;
    cfg.reset_a = 8;
    cfg.fb_b = 'h0403;
    cfg.out_b = 'h0400;
    cfg.seed_b = 'h0001;
    cfg.reset_b = 13;
    cfg.sec_len = 4;
    cfg.sec_code = 128'b0110;
    active_cfg[7] = cfg;
    // Truncated degree 13, register A alone
    cfg = active_cfg[2];
    cfg.combine = 0;
    cfg.reset_b = 8191;
    cfg.sec_len = 1;
    cfg.sec_code = 0;
    active_cfg[8] = cfg;
    for (int chan = 9; chan < TestChannels; chan++) begin
      active_cfg[chan] = bench.random_lfsr();
    end
  endfunction

  // Setup through the register window: shadow writes, then a flip copies forward
  task automatic setup_channels();
    bench.load_random_words(0, 4);
    bench.load_random_words(100, 16);
    bench.load_random_words(984, 40);
    for (int chan = 0; chan < TestChannels; chan++) begin
      bench.program_cfg(chan, active_cfg[chan]);
      flip(chan);
      shadow_cfg[chan] = active_cfg[chan];
    end
    repeat (20) @(posedge clk);
    for (int port = 0; port < Ports; port++) begin
      for (int chan = 0; chan < TestChannels; chan++) begin
        track_valid[port][chan] = 1'b0;
      end
    end
  endtask

  // Window request stream of one port
  function automatic ref_state_t random_base(input ref_cfg_t cfg);
    int unsigned chip;
    int unsigned choice;
    choice = $urandom_range(3);
    if (choice < 2) begin
      chip = cfg.code_len - 1 - $urandom_range(170);
    end else if (choice == 2) begin
      chip = $urandom_range(10);
    end else begin
      chip = $urandom_range(cfg.code_len - 1);
    end
    return ref_state_at(cfg, $urandom, chip, $urandom_range(cfg.sec_len - 1));
  endfunction

  // Request lines of one port, named directly because Verilator refuses a
  // nonblocking write through the array of virtual interfaces
  task automatic drive(input int unsigned port, input bit valid, input chip_req_t request);
    if (port == 0) begin
      chip0.req_valid <= valid;
      chip0.req <= request;
    end else begin
      chip1.req_valid <= valid;
      chip1.req <= request;
    end
  endtask

  task automatic send(input int unsigned port, input int unsigned chan, input bit use_bank,
                      input ref_state_t base, input int unsigned advance);
    expect_t   item;
    ref_cfg_t  cfg;
    chip_req_t request;
    if (defaults_only) begin
      cfg = ref_default_cfg();
    end else begin
      cfg = (use_bank == bank.active[chan]) ? active_cfg[chan] : shadow_cfg[chan];
    end
    ref_window(cfg, base, advance, item.chips, item.wrap, item.wrap_off, item.next);
    item.chan = chan;
    item.base = base;
    item.advance = advance;
    request = '0;
    request.chan = ChanW'(chan);
    request.bank = use_bank;
    request.base = ref_pack(base);
    request.advance = WinOffW'(advance);
    requesting[port] = 1'b1;
    drive(port, 1'b1, request);
    do begin
      @(posedge clk);
    end while (!(ports[port].req_valid && ports[port].req_ready) && !stop_traffic);
    if (stop_traffic) begin
      return;
    end
    item.accept_cycle = cycle;
    pending[port].push_back(item);
    requesting[port] = 1'b0;
    track[port][chan] = item.next;
    track_valid[port][chan] = 1'b1;
  endtask

  task automatic traffic(input int unsigned port, input int unsigned requests);
    int unsigned chan;
    int unsigned advance;
    ref_state_t  base;
    for (int unsigned count = 0; count < requests && !stop_traffic; count++) begin
      chan = $urandom_range(TestChannels - 1);
      advance = ($urandom_range(7) == 0) ? $urandom_range(WindowChips - 1, AdvanceMax) :
          $urandom_range(AdvanceMax);
      if (track_valid[port][chan] && ($urandom_range(3) != 0)) begin
        base = track[port][chan];
      end else begin
        base = random_base(active_cfg[chan]);
      end
      // Shadow-bank requests stay off the channels whose shadow is being rewritten
      send(port, chan, bank.active[chan] ^ ((chan < ShadowWriteFirst) && ($urandom_range(4) == 0)),
           base, advance);
      repeat ($urandom_range(1) ? 0 : $urandom_range(6)) @(posedge clk);
    end
  endtask

  // Response checks
  for (genvar port = 0; port < Ports; port++) begin : g_monitor
    always @(posedge clk) begin
      expect_t item;
      code_state_t next;
      chip_window_t rsp;
      int unsigned latency;
      if (rst_n && ports[port].rsp_valid) begin
        rsp = ports[port].rsp;
        if (pending[port].size() == 0) begin
          bench.fail($sformatf("port %0d: response with no request outstanding", port));
        end else begin
          item = pending[port].pop_front();
          next = ref_pack(item.next);
          latency = cycle - item.accept_cycle;
          if (latency > max_latency) begin
            max_latency = latency;
          end
          if (latency > ResponseLimit) begin
            bench.fail($sformatf("port %0d: response %0d cycles after acceptance", port, latency));
          end
          if (rsp.chips !== item.chips) begin
            bench.fail($sformatf(
                       {
                         "port %0d chan %0d base chip %0d of period %0d advance %0d: ",
                         "chips %h, expected %h"
                       },
                       port,
                       item.chan,
                       item.base.chip,
                       item.base.period,
                       item.advance,
                       rsp.chips,
                       item.chips
                       ));
          end
          if ((rsp.wrap !== item.wrap) ||
              (item.wrap && (rsp.wrap_off !== WinOffW'(item.wrap_off)))) begin
            bench.fail($sformatf(
                       "port %0d chan %0d: wrap %0b at %0d, expected %0b at %0d",
                       port,
                       item.chan,
                       rsp.wrap,
                       rsp.wrap_off,
                       item.wrap,
                       item.wrap_off
                       ));
          end
          if (rsp.next !== next) begin
            bench.fail($sformatf(
                       "port %0d chan %0d: next %p, expected %p", port, item.chan, rsp.next, next));
          end
          checked[port]++;
        end
      end
    end
  end

  // Register traffic beside the windows: scratch code words and shadow fields
  task automatic register_traffic(input int unsigned accesses);
    bit [255:0] bits;
    int unsigned word;
    int unsigned chan;
    bit [31:0] value;
    int unsigned lane;
    for (int unsigned count = 0; count < accesses && !stop_traffic; count++) begin
      word = ScratchFirst + $urandom_range(ScratchWords - 1);
      case ($urandom_range(
          3
      ))
        0: begin
          bits = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
          bench.load_code_word(word, bits);
        end
        1: begin
          for (int lane = 0; lane < 8; lane++) begin
            reg_check(bench.CodeBase + ApbAddrW'((word * 8 + lane) * 4),
                      ref_ram[word][lane*32+:32]);
          end
        end
        2: begin
          chan  = $urandom_range(TestChannels - 1, ShadowWriteFirst);
          value = $urandom;
          lane  = $urandom_range(2);
          bench.reg_write(bench.chan_reg(chan, 12 + lane), value, 1'b0);
          shadow_cfg[chan].sec_code[lane*32+:32] = value;
        end
        default: begin
          chan  = $urandom_range(TestChannels - 1, ShadowWriteFirst);
          value = $urandom_range('h3fff);
          bench.reg_write(bench.chan_reg(chan, 5), value, 1'b0);
          shadow_cfg[chan].seed_a = value;
          reg_check(bench.chan_reg(chan, 5), value);
        end
      endcase
    end
  endtask

  // The reference's period-start flag against the rule written out for one base
  function automatic void check_flag(input ref_cfg_t cfg, input ref_state_t base, input bit wrap,
                                     input int unsigned wrap_off);
    bit [WindowChips-1:0] chips;
    bit ref_wrap;
    int unsigned ref_off;
    ref_state_t next;
    ref_window(cfg, base, 0, chips, ref_wrap, ref_off, next);
    if ((ref_wrap != wrap) || (wrap && (ref_off != wrap_off))) begin
      bench.fail($sformatf(
                 "base chip %0d: reference flag %0b at %0d, expected %0b at %0d",
                 base.chip,
                 ref_wrap,
                 ref_off,
                 wrap,
                 wrap_off
                 ));
    end
  endfunction

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (((pending[0].size() != 0) || (pending[1].size() != 0)) && (waited < 100)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 100) begin
      bench.fail("responses still outstanding 100 cycles after the last request");
    end
  endtask

  initial begin
    bit [31:0] value;
    bit err;
    ref_state_t base;
    if (NumChannels < TestChannels) begin
      $fatal(1, "TEST FAILED: build has fewer channels than the test uses");
    end
    repeat (5) @(posedge clk);

    // Register access and window request in the first cycle after reset
    rst_n <= 1'b1;
    fork
      reg_check(bench.chan_reg(0, 1), 1023);
      send(0, 0, 1'b0, ref_state_at(ref_default_cfg(), 0, 5, 0), 40);
    join
    drain();

    set_codes();
    setup_channels();

    // C/A PRN 1 first chips
    defaults_only = 1'b0;
    send(0, 0, 1'b1, ref_period_start(active_cfg[0], 0, 0), 0);
    wait (chip0.rsp_valid);
    @(posedge clk);
    if (chip0.rsp.chips[9:0] !== 10'b0000010011) begin
      bench.fail($sformatf(
                 "C/A PRN 1 first chips %b, expected 1100100000 in chip order", chip0.rsp.chips[9:0]
                 ));
    end
    drain();

    // Directed windows across period ends with the secondary flip
    for (int chan = 0; chan < TestChannels; chan++) begin
      for (int back = 0; back < 6; back++) begin
        base = ref_state_at(
            active_cfg[chan],
            7,
            active_cfg[chan].code_len - 1 - 31 * back,
            active_cfg[chan].sec_len - 1
        );
        send(back % 2, chan, 1'b1, base, 120 + back);
      end
    end
    drain();

    // Period starts one to three chips after the base are flagged, one at the base is not
    for (int chan = 0; chan < TestChannels; chan++) begin
      for (int offset = 0; offset <= 3; offset++) begin
        base = ref_state_at(
            active_cfg[chan],
            11,
            (offset == 0) ? 0 : active_cfg[chan].code_len - offset,
            active_cfg[chan].sec_len - 1
        );
        check_flag(active_cfg[chan], base, offset != 0, offset);
        send(offset % 2, chan, 1'b1, base, $urandom_range(AdvanceMax));
      end
    end
    drain();

    // Both ports busy with register traffic beside them
    fork
      traffic(0, 400);
      traffic(1, 400);
      register_traffic(120);
    join
    drain();

    // Reset under traffic
    fork
      traffic(0, 1000);
      traffic(1, 1000);
      begin
        repeat ($urandom_range(300, 100)) @(posedge clk);
        stop_traffic = 1'b1;
      end
    join
    rst_n <= 1'b0;
    chip0.req_valid <= 1'b0;
    chip1.req_valid <= 1'b0;
    bank.active <= '0;
    pending[0].delete();
    pending[1].delete();
    repeat (4) @(posedge clk);
    stop_traffic  = 1'b0;
    defaults_only = 1'b1;
    rst_n <= 1'b1;
    fork
      reg_check(bench.chan_reg(2, 6), 1023);
      send(1, 2, 1'b0, ref_state_at(ref_default_cfg(), 3, 1020, 0), 100);
    join
    drain();
    defaults_only = 1'b0;
    setup_channels();
    fork
      traffic(0, 200);
      traffic(1, 200);
      register_traffic(40);
    join
    drain();

    $display("windows checked: port 0 %0d, port 1 %0d, longest response %0d cycles", checked[0],
             checked[1], max_latency);
    $display("register accesses %0d, longest wait %0d cycles", bench.u_master.accesses,
             bench.u_master.max_wait);
    bench.finish((checked[0] > 500) && (checked[1] > 500));
  end

  // Request release
  // A port whose request was taken goes idle on the falling edge unless the next send began on the
  // same rising edge. Under Verilator a clear and a set made by send in one step inside a loop are
  // committed in source order, which lost the next request, so the clear is made here.
  always @(negedge clk) begin
    if (!requesting[0] && chip0.req_valid) chip0.req_valid <= 1'b0;
    if (!requesting[1] && chip1.req_valid) chip1.req_valid <= 1'b0;
  end

endmodule

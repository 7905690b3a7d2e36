// Seeks to random chips with advances up to 2^40 against the reference
module lfg_tb_code_gen_seek;
  import lfg_pkg::*;
  import lfg_tb_code_ref_pkg::*;

  localparam int unsigned Watchdog = 4_000_000;
  localparam int unsigned SeekLimit = 2400;
  localparam int unsigned TestChannels = 8;
  localparam int unsigned RandomSeeks = 300;
  localparam bit [ApbAddrW-1:0] ChanBase = 20'h10000;
  localparam bit [ApbAddrW-1:0] CodeBase = 20'h20000;
  localparam int unsigned CodeOffset = 'h40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned longest = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  lfg_chip_if chip0 ();
  lfg_chip_if chip1 ();
  lfg_seek_if seek ();
  lfg_bank_if bank ();
  lfg_reg_if reg_bus ();

  // No acquisition fill here
  lfg_fill_if fill ();
  assign fill.req_valid = 1'b0;
  assign fill.chan = '0;
  assign fill.active = 1'b0;

  lfg_code_gen dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .chip0  (chip0),
      .chip1  (chip1),
      .seek   (seek),
      .fill   (fill),
      .bank   (bank),
      .reg_bus(reg_bus)
  );

  lfg_tb_reg_master u_master (
      .clk(clk),
      .bus(reg_bus)
  );

  ref_cfg_t cfgs[TestChannels];

  initial begin
    chip0.req_valid = 1'b0;
    chip1.req_valid = 1'b0;
    chip0.req = '0;
    chip1.req = '0;
    seek.req_valid = 1'b0;
    seek.chan = '0;
    seek.bank = 1'b0;
    seek.chip = '0;
    seek.sec = '0;
    seek.period = '0;
    seek.advance = '0;
    bank.active = '0;
    bank.flip_valid = 1'b0;
    bank.flip_chan = '0;
  end

  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    end
  end

  function automatic void fail(input string message);
    $error("%s", message);
    errors++;
  endfunction

  function automatic bit [ApbAddrW-1:0] chan_reg(input int unsigned chan, input int unsigned index);
    return ChanBase + ApbAddrW'(chan * 'h100 + CodeOffset + 4 * index);
  endfunction

  task automatic reg_write(input bit [ApbAddrW-1:0] addr, input bit [31:0] value);
    bit err;
    u_master.write(addr, value, err);
    if (err) begin
      fail($sformatf("write 0x%05h = 0x%08h answered an error", addr, value));
    end
  endtask

  task automatic program_cfg(input int unsigned chan, input ref_cfg_t cfg);
    bit [31:0] words[16];
    ref_cfg_words(cfg, words);
    reg_write(chan_reg(chan, 1), words[1]);
    for (int index = 0; index < 16; index++) begin
      if (index != 1) begin
        reg_write(chan_reg(chan, index), words[index]);
      end
    end
  endtask

  function automatic void set_codes();
    ref_cfg_t cfg;
    cfg = ref_default_cfg();
    cfg.combine = 1;
    cfg.fb_a = 'h204;
    cfg.out_a = 'h200;
    cfg.seed_a = 'h3ff;
    cfg.fb_b = 'h3a6;
    cfg.out_b = 'h022;
    cfg.seed_b = 'h3ff;
    cfg.sec_len = 20;
    cfg.sec_code = 128'h4d4a8;
    cfgs[0] = cfg;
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
    cfgs[1] = cfg;
    cfg.galois_a = 1;
    cfg.galois_b = 1;
    cfg.fb_a = 'h2b71;
    cfg.seed_a = 'h1234;
    cfg.reset_a = 5000;
    cfg.fb_b = 'h3c05;
    cfg.seed_b = 'h3001;
    cfg.reset_b = 10230;
    cfg.sec_len = 100;
    cfgs[2] = cfg;
    cfg = ref_default_cfg();
    cfg.galois_a = 1;
    cfg.code_len = 2000;
    cfg.fb_a = 'h2003;
    cfg.out_a = 'h0101;
    cfg.seed_a = 'h0fff;
    cfg.reset_a = 8;
    cfg.fb_b = 'h0403;
    cfg.seed_b = 'h0001;
    cfg.reset_b = 13;
    cfg.sec_len = 4;
    cfgs[3] = cfg;
    cfg = ref_default_cfg();
    cfg.memory = 1;
    cfg.mem_base = 16;
    cfg.code_len = 4092;
    cfg.sec_len = 25;
    cfgs[4] = cfg;
    for (int chan = 5; chan < TestChannels; chan++) begin
      cfg = ref_default_cfg();
      cfg.combine = $urandom_range(1);
      cfg.galois_a = $urandom_range(1);
      cfg.galois_b = $urandom_range(1);
      cfg.code_len = $urandom_range(10230, 1023);
      cfg.fb_a = $urandom_range('h3fff);
      cfg.fb_b = $urandom_range('h3fff);
      cfg.seed_a = $urandom_range('h3fff);
      cfg.seed_b = $urandom_range('h3fff);
      cfg.reset_a = $urandom_range('h3fff, 8);
      cfg.reset_b = $urandom_range('h3fff, 8);
      cfg.sec_len = $urandom_range(100, 1);
      cfgs[chan] = cfg;
    end
  endfunction

  // One seek, checked against the reference
  task automatic seek_check(input int unsigned chan, input ref_cfg_t cfg, input int unsigned chip,
                            input int unsigned sec, input int unsigned period,
                            input longint unsigned advance);
    code_state_t expected;
    int unsigned started;
    int unsigned took;
    bit expect_err;
    expect_err = (chan >= NumChannels);
    expected   = expect_err ? '0 : ref_pack(ref_seek(cfg, chip, sec, period, advance));
    seek.req_valid <= 1'b1;
    seek.chan <= ChanW'(chan);
    seek.bank <= !bank.active[chan%NumChannels];
    seek.chip <= ChipW'(chip);
    seek.sec <= SecIdxW'(sec);
    seek.period <= PeriodW'(period);
    seek.advance <= 40'(advance);
    do begin
      @(posedge clk);
    end while (!seek.req_ready);
    seek.req_valid <= 1'b0;
    started = cycle;
    do begin
      @(posedge clk);
    end while (!seek.rsp_valid && (cycle - started < SeekLimit));
    took = cycle - started;
    if (took > longest) begin
      longest = took;
    end
    if (!seek.rsp_valid) begin
      fail($sformatf("seek of chan %0d not answered in %0d cycles", chan, SeekLimit));
    end else if ((seek.rsp_err !== expect_err) || (seek.rsp_base !== expected)) begin
      fail($sformatf(
           "seek chan %0d chip %0d sec %0d period %0d advance %0d: %p err %0b, expected %p err %0b",
           chan,
           chip,
           sec,
           period,
           advance,
           seek.rsp_base,
           seek.rsp_err,
           expected,
           expect_err
           ));
    end
    checked++;
  endtask

  task automatic random_seek();
    int unsigned chan;
    int unsigned chip;
    int unsigned sec;
    longint unsigned advance;
    chan = $urandom_range(TestChannels - 1);
    chip = $urandom_range(cfgs[chan].code_len - 1);
    sec  = $urandom_range(cfgs[chan].sec_len - 1);
    case ($urandom_range(
        4
    ))
      0: advance = $urandom_range(20);
      1: advance = longint'($urandom_range(1 << 30));
      2: advance = {$urandom_range(255), $urandom};
      3: begin
        // Land the new prompt on chip 0 or 1 so the base crosses back a period
        advance = longint'($urandom_range(2000)) * cfgs[chan].code_len - chip + $urandom_range(1);
      end
      default: advance = longint'($urandom);
    endcase
    seek_check(chan, cfgs[chan], chip, sec, $urandom, advance);
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Seek in the first cycle after reset, default configuration
    seek_check(0, ref_default_cfg(), 1000, 0, 5, 1_000_000);

    set_codes();
    for (int chan = 0; chan < TestChannels; chan++) begin
      program_cfg(chan, cfgs[chan]);
    end

    // Directed: small advances, a period boundary, advance 2^30 and the largest advance
    seek_check(0, cfgs[0], 0, 0, 0, 0);
    seek_check(0, cfgs[0], 0, 0, 0, 1);
    seek_check(0, cfgs[0], 0, 0, 0, 2);
    seek_check(1, cfgs[1], 10229, 9, 100, 1);
    seek_check(1, cfgs[1], 10229, 9, 100, 3);
    seek_check(2, cfgs[2], 5000, 99, 'hffff_ffff, 1 << 30);
    seek_check(3, cfgs[3], 17, 3, 0, 40'hff_ffff_ffff);
    seek_check(4, cfgs[4], 4091, 24, 7, 4093);
    seek_check(NumChannels, cfgs[0], 0, 0, 0, 10);

    for (int count = 0; count < RandomSeeks; count++) begin
      random_seek();
    end

    // Reset in the middle of a seek, then a seek on the default configuration
    seek.req_valid <= 1'b1;
    seek.chan <= '0;
    seek.chip <= ChipW'(3);
    seek.advance <= 40'd123456789;
    repeat (30) @(posedge clk);
    seek.req_valid <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (seek.rsp_valid) begin
      fail("seek answered during reset");
    end
    rst_n <= 1'b1;
    seek_check(1, ref_default_cfg(), 7, 0, 9, 5000);

    $display("seeks checked %0d, longest %0d cycles", checked, longest);
    if ((errors == 0) && (u_master.errors == 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors + u_master.errors);
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule

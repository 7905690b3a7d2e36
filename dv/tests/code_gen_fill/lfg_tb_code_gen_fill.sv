// Acquisition fills of LFSR and memory codes against the reference
module lfg_tb_code_gen_fill;
  import lfg_pkg::*;
  import lfg_tb_code_ref_pkg::*;

  localparam int unsigned Watchdog = 4_000_000;
  localparam int unsigned FillLimit = 4000;
  localparam int unsigned RamLanes = 8;
  localparam int unsigned TestChannels = 8;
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

  lfg_fill_if fill ();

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
    fill.req_valid = 1'b0;
    fill.chan = '0;
    fill.active = 1'b0;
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

  // Memory code contents, through the register window
  task automatic load_ram(input int unsigned first, input int unsigned words);
    for (int word = first; word < first + words; word++) begin
      for (int lane = 0; lane < RamLanes; lane++) begin
        bit [31:0] value;
        value = $urandom;
        reg_write(CodeBase + ApbAddrW'(word * 32 + lane * 4), value);
        ref_ram[word][lane*32+:32] = value;
      end
    end
  endtask

  // One fill, checked beat by beat against the reference primary code
  task automatic fill_check(input int unsigned chan, input bit active, input ref_cfg_t cfg,
                            input bit refuse);
    ref_state_t state;
    int unsigned beat = 0;
    int unsigned waited = 0;
    int unsigned beats;
    bit done = 0;
    fill.req_valid <= 1'b1;
    fill.chan <= ChanW'(chan);
    fill.active <= active;
    do @(posedge clk); while (!fill.req_ready);
    fill.req_valid <= 1'b0;
    state = ref_period_start(cfg, 0, 0);
    beats = (cfg.code_len + 7) / 8;
    while (!done && waited < FillLimit) begin
      @(posedge clk);
      waited++;
      if (fill.data_valid) begin
        if (refuse) begin
          if (!fill.err || !fill.data_last) fail($sformatf("chan %0d: refusal not flagged", chan));
          done = 1;
        end else begin
          bit [7:0] expected = '0;
          for (int position = 0; position < 8; position++) begin
            if (beat * 8 + position < cfg.code_len) begin
              expected[position] = ref_primary(cfg, state);
              state = ref_next(cfg, state);
            end
          end
          if (fill.err) fail($sformatf("chan %0d: unexpected err", chan));
          if (fill.data !== expected) begin
            fail($sformatf(
                 "chan %0d beat %0d: chips %02h, expected %02h", chan, beat, fill.data, expected));
          end
          if (fill.data_last !== (beat == beats - 1)) begin
            fail($sformatf("chan %0d beat %0d: last %0b", chan, beat, fill.data_last));
          end
          if (fill.data_last) begin
            if (fill.length != ChipW'(cfg.code_len)) begin
              fail($sformatf("chan %0d: length %0d, expected %0d", chan, fill.length, cfg.code_len
                   ));
            end
            done = 1;
          end
          beat++;
        end
      end
    end
    if (!done) fail($sformatf("chan %0d: fill not finished in %0d cycles", chan, FillLimit));
    if (!refuse && beat != beats) fail($sformatf("chan %0d: %0d beats", chan, beat));
    checked++;
    if (waited > longest) longest = waited;
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Fill in the first cycle after reset, default configuration
    fill_check(0, 1'b1, ref_default_cfg(), 1'b0);

    set_codes();
    for (int chan = 0; chan < TestChannels; chan++) begin
      program_cfg(chan, cfgs[chan]);
    end
    load_ram(16, 16);

    // Every channel from its shadow bank, the active bank and a refused channel
    for (int chan = 0; chan < TestChannels; chan++) begin
      fill_check(chan, 1'b0, cfgs[chan], 1'b0);
    end
    fill_check(2, 1'b1, ref_default_cfg(), 1'b0);
    fill_check(NumChannels, 1'b0, cfgs[0], 1'b1);

    // Fill while the seek path and the windows are busy
    seek.req_valid <= 1'b1;
    seek.chan <= ChanW'(1);
    seek.bank <= 1'b1;
    seek.advance <= 40'd123456789;
    fill_check(1, 1'b0, cfgs[1], 1'b0);
    seek.req_valid <= 1'b0;

    // Reset in the middle of a fill, then a fill on the default configuration
    fill.req_valid <= 1'b1;
    fill.chan <= ChanW'(1);
    fill.active <= 1'b0;
    repeat (40) @(posedge clk);
    fill.req_valid <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (fill.data_valid) begin
      fail("fill answered during reset");
    end
    rst_n <= 1'b1;
    fill_check(3, 1'b0, ref_default_cfg(), 1'b0);

    $display("fills checked %0d, longest %0d cycles", checked, longest);
    if ((errors == 0) && (u_master.errors == 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors + u_master.errors);
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule

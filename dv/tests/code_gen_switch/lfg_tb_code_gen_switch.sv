// Chip windows across a bank switch against the reference, bank locks, copy requests and the code length query
module lfg_tb_code_gen_switch;
  import lfg_pkg::*;
  import lfg_tb_code_ref_pkg::*;

  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned PlainLimit = 32;
  localparam int unsigned SwitchLimit = 48;
  localparam int unsigned RateLimit = 80;
  localparam int unsigned RandomCases = 60;
  localparam int unsigned Pairs = 8;
  localparam logic [FreqW-1:0] SlowWord = 32'h0666_6666;
  localparam logic [FreqW-1:0] FastWord = 32'h3fff_fffc;
  localparam logic [FreqW-1:0] DownFactor = 32'h1999_999a;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned checked = 0;
  int unsigned switched_seen = 0;
  int unsigned rate_seen = 0;
  int unsigned longest[3] = '{0, 0, 0};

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

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  initial bench.idle();
  always @(posedge clk) bench.watchdog(cycle);

  ref_cfg_t old_cfgs[Pairs];
  ref_cfg_t new_cfgs[Pairs];

  // Codes: equal and different secondary lengths, LFSR and memory on either side
  function automatic ref_cfg_t memory_cfg(input int unsigned base, input int unsigned length,
                                          input int unsigned sec_len);
    ref_cfg_t cfg;
    cfg = bench.random_lfsr(1'b1, sec_len);
    cfg.memory = 1;
    cfg.mem_base = base;
    cfg.code_len = length;
    return cfg;
  endfunction

  function automatic void set_codes();
    old_cfgs[0] = bench.random_lfsr(1'b1, 20);
    new_cfgs[0] = bench.random_lfsr(1'b1, 20);
    old_cfgs[1] = bench.random_lfsr(1'b1, 20);
    new_cfgs[1] = bench.random_lfsr(1'b1, 100);
    old_cfgs[2] = bench.random_lfsr(1'b1, 1);
    new_cfgs[2] = memory_cfg(100, 4092, 25);
    old_cfgs[3] = memory_cfg(200, 10230, 4);
    new_cfgs[3] = bench.random_lfsr(1'b1, 10);
    old_cfgs[4] = memory_cfg(300, 1023, 5);
    new_cfgs[4] = memory_cfg(400, 2046, 5);
    old_cfgs[5] = bench.random_lfsr(1'b1, $urandom_range(100, 1));
    new_cfgs[5] = bench.random_lfsr(1'b1, $urandom_range(100, 1));
    old_cfgs[6] = bench.random_lfsr(1'b1, 1);
    new_cfgs[6] = bench.random_lfsr(1'b1, 1);
    // The old and new code are the same, as for a change of loop settings only
    old_cfgs[7] = bench.random_lfsr(1'b1, 50);
    new_cfgs[7] = old_cfgs[7];
  endfunction

  // Bank 1 gets the old code and becomes active, bank 0 the new one. No copy
  // request goes with the flip, so the shadow keeps what is written next.
  task automatic setup_channels();
    bench.load_random_words(100, 16);
    bench.load_random_words(200, 40);
    bench.load_random_words(300, 4);
    bench.load_random_words(400, 8);
    for (int chan = 0; chan < Pairs; chan++) begin
      bench.program_cfg(chan, old_cfgs[chan]);
      @(posedge clk);
      bank.active[chan] <= 1'b1;
      bank.flip_valid <= 1'b1;
      bank.flip_chan <= ChanW'(chan);
      @(posedge clk);
      bank.flip_valid <= 1'b0;
      repeat (4) @(posedge clk);
      bench.program_cfg(chan, new_cfgs[chan]);
    end
  endtask

  function automatic logic [FreqW-1:0] rate_up(input logic [FreqW-1:0] word);
    logic [35:0] scaled;
    scaled = 36'(word) * 36'd10;
    return (scaled > 36'(CodeWordMax)) ? CodeWordMax : scaled[31:0];
  endfunction

  function automatic logic [FreqW-1:0] rate_down(input logic [FreqW-1:0] word);
    logic [63:0] scaled;
    scaled = 64'(word) * 64'(DownFactor);
    return scaled[63:32];
  endfunction

  // One request on port 0 and its check. wrap_at is the wanted W, 0 for a
  // base far from the period end, and period_skew moves the target period.
  task automatic one_case(input string name, input int unsigned chan, input int unsigned wrap_at,
                          input rate_change_e rate, input bit [CodeFracW-1:0] code_frac,
                          input int unsigned period_skew);
    ref_cfg_t old_cfg;
    ref_cfg_t new_cfg;
    ref_state_t base;
    ref_switch_t want;
    chip_req_t request;
    logic [FreqW-1:0] word;
    logic [FreqW-1:0] sw_word;
    int unsigned chip;
    int unsigned sw_sec;
    int unsigned advance;
    int unsigned waited;
    int unsigned limit;
    int unsigned kind;
    old_cfg = old_cfgs[chan];
    new_cfg = new_cfgs[chan];
    word = (rate == RATE_DOWN) ? FastWord - $urandom_range('h10000) :
        SlowWord + $urandom_range('h10000);
    sw_word = (rate == RATE_UP) ? rate_up(word) : (rate == RATE_DOWN) ? rate_down(word) : word;
    chip = (wrap_at == 0) ? $urandom_range(old_cfg.code_len - 200) : old_cfg.code_len - wrap_at;
    base = ref_state_at(old_cfg, $urandom, chip, $urandom_range(old_cfg.sec_len - 1));
    sw_sec = $urandom_range(new_cfg.sec_len - 1);
    advance = int'((64'(code_frac) + 64'(512) * 64'(word)) >> 32);

    if (period_skew == 0) begin
      want = ref_switch_window(old_cfg, new_cfg, base, advance, sw_sec, rate != RATE_SAME,
                               code_frac, word, sw_word);
    end else begin
      want.switched  = 0;
      want.old_next  = 0;
      want.new_prev  = 0;
      want.sw_sample = 512;
      want.advance   = advance;
      ref_window(old_cfg, base, advance, want.chips, want.wrap, want.wrap_off, want.next);
    end

    request = '0;
    request.chan = ChanW'(chan);
    request.bank = 1'b1;
    request.base = ref_pack(base);
    request.advance = WinOffW'(advance);
    request.sw.valid = 1'b1;
    request.sw.bank = 1'b0;
    request.sw.period = PeriodW'(base.period + 1 + period_skew);
    request.sw.sec = SecIdxW'(sw_sec);
    request.sw_rate = rate;
    request.code_frac = code_frac;
    request.code_fw = word;
    request.sw_code_fw = sw_word;

    @(posedge clk);
    chip0.req_valid <= 1'b1;
    chip0.req <= request;
    do @(posedge clk); while (!chip0.req_ready);
    chip0.req_valid <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!chip0.rsp_valid && waited < 200);
    limit = !want.switched ? PlainLimit : (rate == RATE_SAME) ? SwitchLimit : RateLimit;
    kind  = !want.switched ? 0 : (rate == RATE_SAME) ? 1 : 2;
    if (waited > longest[kind]) longest[kind] = waited;
    checked++;
    switched_seen += want.switched;
    rate_seen += want.switched && (rate != RATE_SAME);
    if (!chip0.rsp_valid) begin
      bench.fail($sformatf("%s: no response", name));
    end else begin
      if (waited > limit) bench.fail($sformatf("%s: response after %0d cycles", name, waited));
      if (chip0.rsp.chips !== want.chips) begin
        bench.fail($sformatf(
                   "%s (W %0d): chips\n  seen %h\n  want %h",
                   name,
                   want.wrap_off,
                   chip0.rsp.chips,
                   want.chips
                   ));
      end
      if (chip0.rsp.wrap !== want.wrap || chip0.rsp.wrap_off !== WinOffW'(want.wrap_off)) begin
        bench.fail($sformatf(
                   "%s: wrap %0b at %0d, want %0b at %0d",
                   name,
                   chip0.rsp.wrap,
                   chip0.rsp.wrap_off,
                   want.wrap,
                   want.wrap_off
                   ));
      end
      if (chip0.rsp.switched !== want.switched || chip0.rsp.old_next !== want.old_next ||
          chip0.rsp.new_prev !== want.new_prev) begin
        bench.fail($sformatf(
                   "%s: switched %0b old_next %0b new_prev %0b, want %0b %0b %0b",
                   name,
                   chip0.rsp.switched,
                   chip0.rsp.old_next,
                   chip0.rsp.new_prev,
                   want.switched,
                   want.old_next,
                   want.new_prev
                   ));
      end
      if (chip0.rsp.advance !== WinOffW'(want.advance) ||
          chip0.rsp.sw_sample !== (SampleInBlockW + 1)'(want.sw_sample)) begin
        bench.fail($sformatf(
                   "%s: advance %0d sample %0d, want %0d and %0d",
                   name,
                   chip0.rsp.advance,
                   chip0.rsp.sw_sample,
                   want.advance,
                   want.sw_sample
                   ));
      end
      if (chip0.rsp.next !== ref_pack(want.next)) begin
        bench.fail($sformatf("%s: next %p, want %p", name, chip0.rsp.next, ref_pack(want.next)));
      end
    end
  endtask

  // Locks and copy requests of the register part
  task automatic lock_and_copy();
    bit [31:0] value;
    bit err;
    bank.lock[2] <= 1'b1;
    @(posedge clk);
    bench.reg_write(bench.chan_reg(2, 11), 32'd7, 1'b1);
    bench.reg_write(bench.chan_reg(3, 11), new_cfgs[3].sec_len, 1'b0);
    bank.lock[2] <= 1'b0;
    @(posedge clk);
    bench.reg_write(bench.chan_reg(2, 11), new_cfgs[2].sec_len, 1'b0);

    // A copy request copies the active entry into the shadow and refuses writes until then
    @(posedge clk);
    bank.copy_valid <= 1'b1;
    bank.copy_chan  <= ChanW'(6);
    @(posedge clk);
    bank.copy_valid <= 1'b0;
    bench.u_master.write(bench.chan_reg(6, 11), 32'd3, err);
    repeat (40) @(posedge clk);
    bench.u_master.read(bench.chan_reg(6, 1), value, err);
    if (err || value != old_cfgs[6].code_len) begin
      bench.fail($sformatf(
                 "copied shadow code length %0d err %0b, want %0d", value, err, old_cfgs[6].code_len
                 ));
    end
    bench.program_cfg(6, new_cfgs[6]);
  endtask

  // Code length query of both banks
  task automatic query_check(input int unsigned chan, input bit which, input ref_cfg_t cfg);
    int unsigned waited;
    @(posedge clk);
    bench.query.req  <= 1'b1;
    bench.query.chan <= ChanW'(chan);
    bench.query.bank <= which;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!bench.query.ack && waited < 64);
    bench.query.req <= 1'b0;
    if (!bench.query.ack || bench.query.code_len != ChipW'(cfg.code_len) ||
        bench.query.sec_len != SecIdxW'(cfg.sec_len)) begin
      bench.fail($sformatf(
                 "query of channel %0d bank %0d: ack %0b, %0d and %0d, want %0d and %0d",
                 chan,
                 which,
                 bench.query.ack,
                 bench.query.code_len,
                 bench.query.sec_len,
                 cfg.code_len,
                 cfg.sec_len
                 ));
    end
  endtask

  initial begin
    static int unsigned boundary[] = '{1, 2, 3, 7, 8, 9, 15, 16, 17, 80, 151, 152, 153, 159};
    set_codes();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    setup_channels();
    lock_and_copy();
    for (int chan = 0; chan < Pairs; chan++) begin
      query_check(chan, 1'b1, old_cfgs[chan]);
      query_check(chan, 1'b0, new_cfgs[chan]);
    end

    // Every boundary offset on every pair, at the same rate and with a rate change
    for (int chan = 0; chan < Pairs; chan++) begin
      foreach (boundary[index]) begin
        one_case($sformatf("pair %0d W %0d", chan, boundary[index]), chan, boundary[index],
                 RATE_SAME, $urandom, 0);
      end
      one_case($sformatf("pair %0d rate up", chan), chan, $urandom_range(3, 30), RATE_UP, $urandom,
               0);
      one_case($sformatf("pair %0d rate down", chan), chan, $urandom_range(3, 150), RATE_DOWN,
               $urandom, 0);
      one_case($sformatf("pair %0d rate up at W 2", chan), chan, 2, RATE_UP, 32'h0100_0000, 0);
      one_case($sformatf("pair %0d rate up out of reach", chan), chan, 150, RATE_UP, $urandom, 0);
      one_case($sformatf("pair %0d rate up passed at W 1", chan), chan, 1, RATE_UP, $urandom, 0);
      one_case($sformatf("pair %0d rate up passed at W 2", chan), chan, 2, RATE_UP, 32'hf000_0000,
               0);
      one_case($sformatf("pair %0d far from the end", chan), chan, 0, RATE_SAME, $urandom, 0);
      one_case($sformatf("pair %0d target not next", chan), chan, 20, RATE_SAME, $urandom, 1);
    end

    for (int index = 0; index < RandomCases; index++) begin
      one_case($sformatf("random %0d", index), $urandom_range(Pairs - 1), $urandom_range(
               1, WindowChips - 1), rate_change_e'($urandom_range(2)), $urandom, 0);
    end

    $display("%0d windows checked, %0d switched, %0d with a rate change", checked, switched_seen,
             rate_seen);
    $display("longest response: %0d plain, %0d switched, %0d switched with a rate change",
             longest[0], longest[1], longest[2]);
    bench.finish(switched_seen > 0 && rate_seen > 0);
  end

endmodule

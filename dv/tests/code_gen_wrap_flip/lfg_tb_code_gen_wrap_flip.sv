// Plain chip windows whose period end falls inside an eight-sample group, against the reference
module lfg_tb_code_gen_wrap_flip;
  import lfg_pkg::*;
  import lfg_tb_code_ref_pkg::*;

  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned PlainLimit = 32;
  localparam int unsigned Channels = 4;
  localparam int unsigned Lanes = 8;
  localparam int unsigned RandomCases = 12;
  localparam logic [FreqW-1:0] SlowWord = 32'h0666_6666;
  localparam logic [FreqW-1:0] FastWord = 32'h3fff_fffc;
  localparam longint unsigned ChipOne = 64'h1_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned checked = 0;
  int unsigned mid_group_flips = 0;
  int unsigned lane_zero_flips = 0;
  int unsigned mid_group_steady = 0;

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

  ref_cfg_t cfgs[Channels];

  // Two codes whose secondary bit changes at every period end, one with a
  // random secondary code and one with none
  function automatic void set_codes();
    cfgs[0] = bench.random_lfsr(1'b1, 2);
    cfgs[0].sec_code = 128'b10;
    cfgs[1] = bench.random_lfsr(1'b0, 20);
    cfgs[2] = bench.random_lfsr(1'b0, 4);
    cfgs[2].memory = 1;
    cfgs[2].mem_base = 100;
    cfgs[2].code_len = 1023;
    cfgs[2].sec_code = 128'b0101;
    cfgs[3] = bench.random_lfsr(1'b1, 1);
  endfunction

  // Each code goes into bank 1, which then becomes active
  task automatic setup_channels();
    bench.load_random_words(100, 4);
    for (int chan = 0; chan < Channels; chan++) begin
      bench.program_cfg(chan, cfgs[chan]);
      @(posedge clk);
      bank.active[chan] <= 1'b1;
      bank.flip_valid <= 1'b1;
      bank.flip_chan <= ChanW'(chan);
      @(posedge clk);
      bank.flip_valid <= 1'b0;
      repeat (4) @(posedge clk);
    end
  endtask

  // First sample whose prompt, two chips past the base, reaches offset W,
  // where the engine dumps. 512 when the block ends first.
  function automatic int unsigned dump_sample(input int unsigned wrap_at,
                                              input logic [CodeFracW-1:0] code_frac,
                                              input logic [FreqW-1:0] word);
    longint unsigned position;
    longint unsigned previous;
    for (int unsigned sample = 0; sample < SamplesPerBlock; sample ++) begin
      position = 2 * ChipOne + longint'(code_frac) + longint'(sample) * longint'(word);
      previous = position - longint'(word);
      if ((previous >> 32) < longint'(wrap_at) && (position >> 32) >= longint'(wrap_at)) begin
        return sample;
      end
    end
    return SamplesPerBlock;
  endfunction

  task automatic send(input int unsigned port, input chip_req_t request, output chip_window_t rsp,
                      output int unsigned waited);
    @(posedge clk);
    if (port == 0) begin
      chip0.req_valid <= 1'b1;
      chip0.req <= request;
      do @(posedge clk); while (!chip0.req_ready);
      chip0.req_valid <= 1'b0;
    end else begin
      chip1.req_valid <= 1'b1;
      chip1.req <= request;
      do @(posedge clk); while (!chip1.req_ready);
      chip1.req_valid <= 1'b0;
    end
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!((port == 0) ? chip0.rsp_valid : chip1.rsp_valid) && waited < 200);
    rsp = (port == 0) ? chip0.rsp : chip1.rsp;
    if (!((port == 0) ? chip0.rsp_valid : chip1.rsp_valid)) waited = 0;
  endtask

  // One window with its period start at offset W of a burst with the given
  // code fraction and word, checked against the reference
  task automatic one_case(input string name, input int unsigned port, input int unsigned chan,
                          input int unsigned wrap_at, input logic [CodeFracW-1:0] code_frac,
                          input logic [FreqW-1:0] word);
    ref_cfg_t cfg;
    ref_state_t base;
    ref_state_t next;
    chip_req_t request;
    chip_window_t rsp;
    bit [RefWindowChips-1:0] chips;
    bit wrap;
    int unsigned wrap_off;
    int unsigned advance;
    int unsigned waited;
    int unsigned sample;
    bit flip;
    cfg = cfgs[chan];
    base = ref_state_at(cfg, $urandom, cfg.code_len - wrap_at, $urandom_range(cfg.sec_len - 1));
    advance = int'((64'(code_frac) + 64'(SamplesPerBlock) * 64'(word)) >> 32);
    ref_window(cfg, base, advance, chips, wrap, wrap_off, next);

    // Which corner this window is
    sample = dump_sample(wrap_at, code_frac, word);
    flip   = cfg.sec_code[base.sec] != cfg.sec_code[(base.sec+1)%cfg.sec_len];
    if (sample < SamplesPerBlock && (sample % Lanes) != 0) begin
      if (flip) mid_group_flips++;
      else mid_group_steady++;
    end else if (sample < SamplesPerBlock && flip) begin
      lane_zero_flips++;
    end

    request = '0;
    request.chan = ChanW'(chan);
    request.bank = 1'b1;
    request.base = ref_pack(base);
    request.advance = WinOffW'(advance);
    request.code_frac = code_frac;
    request.code_fw = word;
    send(port, request, rsp, waited);
    checked++;

    if (waited == 0) begin
      bench.fail($sformatf("%s: no response", name));
    end else begin
      if (waited > PlainLimit) bench.fail($sformatf("%s: response after %0d cycles", name, waited));
      if (rsp.chips !== chips) begin
        bench.fail($sformatf(
                   "%s (W %0d, dump sample %0d): chips\n  seen %h\n  want %h",
                   name,
                   wrap_at,
                   sample,
                   rsp.chips,
                   chips
                   ));
      end
      if (rsp.wrap !== wrap || rsp.wrap_off !== WinOffW'(wrap_off)) begin
        bench.fail(
            $sformatf(
            "%s: wrap %0b at %0d, want %0b at %0d", name, rsp.wrap, rsp.wrap_off, wrap, wrap_off));
      end
      if (rsp.switched !== 1'b0 || rsp.old_next !== 1'b0 || rsp.new_prev !== 1'b0 ||
          rsp.advance !== WinOffW'(advance) ||
          rsp.sw_sample !== (SampleInBlockW + 1)'(SamplesPerBlock)) begin
        bench.fail($sformatf(
                   "%s: switched %0b advance %0d sample %0d, want 0, %0d and 512",
                   name,
                   rsp.switched,
                   rsp.advance,
                   rsp.sw_sample,
                   advance
                   ));
      end
      if (rsp.next !== ref_pack(next)) begin
        bench.fail($sformatf("%s: next %p, want %p", name, rsp.next, ref_pack(next)));
      end
    end
  endtask

  // The code fraction that puts the dump exactly on a chosen sample, with W
  // the first offset that sample reaches
  task automatic case_at_sample(input int unsigned port, input int unsigned chan,
                                input int unsigned sample, input logic [FreqW-1:0] word);
    longint unsigned travel;
    longint unsigned chips_on;
    logic [CodeFracW-1:0] code_frac;
    travel = longint'(sample) * longint'(word);
    chips_on = (travel + ChipOne - 1) >> 32;
    code_frac = CodeFracW'((chips_on << 32) - travel);
    one_case($sformatf("channel %0d sample %0d word %h", chan, sample, word), port, chan,
             int'(chips_on) + 2, code_frac, word);
  endtask

  initial begin
    static int unsigned samples[] = '{0, 1, 3, 7, 8, 9, 100, 255, 256, 300, 504, 511};
    logic [FreqW-1:0] words[2];
    logic [FreqW-1:0] word;
    int unsigned reach;
    set_codes();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    setup_channels();
    words[0] = SlowWord + $urandom_range('h10000);
    words[1] = FastWord - $urandom_range('h10000);

    // Dumps on chosen samples, on lane 0 and inside a group, on both ports
    for (int chan = 0; chan < Channels; chan++) begin
      foreach (words[rate]) begin
        foreach (samples[index]) begin
          case_at_sample((chan + index) % 2, chan, samples[index], words[rate]);
        end
      end
    end

    // Random fractions and offsets, some of them past the end of the block
    for (int index = 0; index < RandomCases * Channels; index++) begin
      word  = words[index%2];
      reach = 2 + int'((64'(SamplesPerBlock) * 64'(word)) >> 32);
      one_case($sformatf("random %0d", index), index % 2, index % Channels, $urandom_range(
               reach + 4, 3), $urandom, word);
    end

    $display(
        "%0d windows checked: %0d period ends inside a group with a secondary flip, %0d on lane 0 with a flip, %0d inside a group without",
        checked, mid_group_flips, lane_zero_flips, mid_group_steady);
    bench.finish(mid_group_flips > 0 && lane_zero_flips > 0 && mid_group_steady > 0);
  end

endmodule

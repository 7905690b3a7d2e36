// Acquisition fills of LFSR and memory codes against the reference
module lfg_tb_code_gen_fill;
  import lfg_pkg::*;
  import lfg_tb_code_ref_pkg::*;

  localparam int unsigned Watchdog = 4_000_000;
  localparam int unsigned FillLimit = 4000;
  localparam int unsigned TestChannels = 8;

  // Fill times of the code generator's specification, from acceptance to the last beat
  localparam int unsigned FillCycles1023 = 219;
  localparam int unsigned FillCycles10230 = 1980;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned checked = 0;
  int unsigned longest = 0;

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

  // The simulator seeds every process from its place in this module, so these four stay ahead of
  // the stimulus. Moving one changes the random draws of every seed.
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  initial bench.idle();
  always @(posedge clk) bench.watchdog(cycle);

  ref_cfg_t cfgs[TestChannels];

  // One fill, checked beat by beat against the reference primary code
  task automatic fill_check(input int unsigned chan, input bit active, input ref_cfg_t cfg,
                            input bit refuse, output int unsigned cycles);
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
          if (!fill.err || !fill.data_last)
            bench.fail($sformatf("chan %0d: refusal not flagged", chan));
          done = 1;
        end else begin
          bit [7:0] expected = '0;
          for (int position = 0; position < 8; position++) begin
            if (beat * 8 + position < cfg.code_len) begin
              expected[position] = ref_primary(cfg, state);
              state = ref_next(cfg, state);
            end
          end
          if (fill.err) bench.fail($sformatf("chan %0d: unexpected err", chan));
          if (fill.data !== expected) begin
            bench.fail(
                $sformatf(
                "chan %0d beat %0d: chips %02h, expected %02h", chan, beat, fill.data, expected));
          end
          if (fill.data_last !== (beat == beats - 1)) begin
            bench.fail($sformatf("chan %0d beat %0d: last %0b", chan, beat, fill.data_last));
          end
          if (fill.data_last) begin
            if (fill.length != ChipW'(cfg.code_len)) begin
              bench.fail($sformatf(
                         "chan %0d: length %0d, expected %0d", chan, fill.length, cfg.code_len));
            end
            done = 1;
          end
          beat++;
        end
      end
    end
    if (!done) bench.fail($sformatf("chan %0d: fill not finished in %0d cycles", chan, FillLimit));
    if (!refuse && beat != beats) bench.fail($sformatf("chan %0d: %0d beats", chan, beat));
    cycles = waited;
    checked++;
    if (waited > longest) longest = waited;
  endtask

  // Seek state seen by the fill: whether a seek was in progress when the fill
  // was taken, and how many seeks answered during it
  bit seek_busy_at_fill = 1'b0;
  int unsigned seeks_during_fill = 0;
  bit fill_open = 1'b0;

  always @(posedge clk) begin
    if (fill.req_valid && fill.req_ready) begin
      seek_busy_at_fill <= !seek.req_ready;
      seeks_during_fill <= 0;
      fill_open <= 1'b1;
    end else if (fill.data_valid && fill.data_last) begin
      fill_open <= 1'b0;
    end
    if (fill_open && seek.rsp_valid) seeks_during_fill <= seeks_during_fill + 1;
  end

  // A seek of channel 1's 10,230-chip code to its prompt chip 10,229, whose
  // base count of 10,227 chips on register B (reset length 16,383) keeps the
  // seek path busy for over a thousand cycles
  task automatic start_seek(input bit hold);
    @(posedge clk);
    seek.req_valid <= 1'b1;
    seek.chan <= ChanW'(1);
    seek.bank <= 1'b1;
    seek.chip <= '0;
    seek.sec <= '0;
    seek.period <= '0;
    seek.advance <= 40'd10229 + 40'd10230 * 40'd1000;
    do @(posedge clk); while (!(seek.req_valid && seek.req_ready));
    if (!hold) seek.req_valid <= 1'b0;
    repeat (8) @(posedge clk);
    if (seek.req_ready) bench.fail("seek not in progress before the fill");
  endtask

  // The fill of a code with a seek in progress takes exactly the cycles of the
  // same fill alone, and no more than the specification's figure
  task automatic fill_beside_seek(input int unsigned chan, input ref_cfg_t cfg,
                                  input int unsigned alone, input int unsigned limit,
                                  input bit hold);
    int unsigned cycles;
    start_seek(hold);
    fill_check(chan, 1'b0, cfg, 1'b0, cycles);
    seek.req_valid <= 1'b0;
    wait (seek.req_ready);
    @(posedge clk);
    $display(
        "fill of %0d chips: %0d cycles alone, %0d with a seek in progress%s, %0d seeks answered",
        cfg.code_len, alone, cycles, hold ? " and seeks back to back" : "", seeks_during_fill);
    if (!seek_busy_at_fill)
      bench.fail($sformatf("chan %0d: no seek in progress at the fill", chan));
    if (!hold && cycles != alone) begin
      bench.fail($sformatf(
                 "chan %0d: fill took %0d cycles beside a seek, %0d alone", chan, cycles, alone));
    end
    if (cycles > limit) begin
      bench.fail($sformatf("chan %0d: fill took %0d cycles, above %0d", chan, cycles, limit));
    end
  endtask

  initial begin
    int unsigned cycles;
    int unsigned alone  [TestChannels];

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Fill in the first cycle after reset, default configuration
    fill_check(0, 1'b1, ref_default_cfg(), 1'b0, cycles);

    bench.code_set(cfgs);
    for (int chan = 0; chan < TestChannels; chan++) begin
      bench.program_cfg(chan, cfgs[chan]);
    end
    bench.load_random_words(16, 16);

    // Every channel from its shadow bank, the active bank and a refused channel
    for (int chan = 0; chan < TestChannels; chan++) begin
      fill_check(chan, 1'b0, cfgs[chan], 1'b0, alone[chan]);
    end
    fill_check(2, 1'b1, ref_default_cfg(), 1'b0, cycles);
    fill_check(NumChannels, 1'b0, cfgs[0], 1'b1, cycles);

    // The C/A code and the 10,230-chip code with a seek in progress, then with
    // seeks requested back to back through the fill
    fill_beside_seek(0, cfgs[0], alone[0], FillCycles1023, 1'b0);
    fill_beside_seek(1, cfgs[1], alone[1], FillCycles10230, 1'b0);
    fill_beside_seek(1, cfgs[1], alone[1], FillCycles10230, 1'b1);
    if (alone[0] > FillCycles1023 || alone[1] > FillCycles10230) begin
      bench.fail($sformatf(
                 "fills alone took %0d and %0d cycles, above %0d and %0d",
                 alone[0],
                 alone[1],
                 FillCycles1023,
                 FillCycles10230
                 ));
    end

    // A seek taken in the fill's own cycle reads the configuration first, which
    // costs the fill one cycle
    @(posedge clk);
    seek.req_valid <= 1'b1;
    seek.advance   <= 40'd10229 + 40'd10230 * 40'd1000;
    fill_check(0, 1'b0, cfgs[0], 1'b0, cycles);
    seek.req_valid <= 1'b0;
    $display("fill of %0d chips: %0d cycles with a seek taken in the same cycle", cfgs[0].code_len,
             cycles);
    if (cycles > alone[0] + 1) begin
      bench.fail($sformatf(
                 "fill took %0d cycles beside a seek taken with it, %0d alone", cycles, alone[0]));
    end
    wait (seek.req_ready);

    // Reset in the middle of a fill, then a fill on the default configuration
    fill.req_valid <= 1'b1;
    fill.chan <= ChanW'(1);
    fill.active <= 1'b0;
    repeat (40) @(posedge clk);
    fill.req_valid <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (fill.data_valid) begin
      bench.fail("fill answered during reset");
    end
    rst_n <= 1'b1;
    fill_check(3, 1'b0, ref_default_cfg(), 1'b0, cycles);

    $display("fills checked %0d, longest %0d cycles", checked, longest);
    bench.finish();
  end

endmodule

// Seeks to random chips with advances up to 2^40 against the reference
module lfg_tb_code_gen_seek;
  import lfg_pkg::*;
  import lfg_tb_code_ref_pkg::*;

  localparam int unsigned Watchdog = 4_000_000;
  localparam int unsigned SeekLimit = 2400;
  localparam int unsigned TestChannels = 8;
  localparam int unsigned RandomSeeks = 300;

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
      bench.fail($sformatf("seek of chan %0d not answered in %0d cycles", chan, SeekLimit));
    end else if ((seek.rsp_err !== expect_err) || (seek.rsp_base !== expected)) begin
      bench.fail($sformatf(
                 {
                   "seek chan %0d chip %0d sec %0d period %0d advance %0d: ",
                   "%p err %0b, expected %p err %0b"
                 },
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

    bench.code_set(cfgs);
    for (int chan = 0; chan < TestChannels; chan++) begin
      bench.program_cfg(chan, cfgs[chan]);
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
      bench.fail("seek answered during reset");
    end
    rst_n <= 1'b1;
    seek_check(1, ref_default_cfg(), 7, 0, 9, 5000);

    $display("seeks checked %0d, longest %0d cycles", checked, longest);
    bench.finish();
  end

endmodule

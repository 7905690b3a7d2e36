// Code generator register window: reset values, legality, code RAM loads and bank copy-forward
module lfg_tb_code_gen_regs;
  import lfg_pkg::*;
  import lfg_tb_code_ref_pkg::*;

  localparam int unsigned Watchdog = 1_000_000;
  localparam int unsigned CfgRegs = 16;
  localparam bit [ApbAddrW-1:0] ChanBase = 20'h10000;
  localparam bit [ApbAddrW-1:0] CodeBase = 20'h20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned checks = 0;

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

  task automatic expect_access(input bit write, input bit [ApbAddrW-1:0] addr,
                               input bit [31:0] wdata, input bit [3:0] wstrb, input bit expect_err,
                               input bit [31:0] expect_rdata);
    bit [31:0] rdata;
    bit err;
    bench.u_master.access(write, addr, wdata, wstrb, rdata, err);
    checks++;
    if (err !== expect_err) begin
      bench.fail($sformatf(
                 "%s 0x%05h: err %0b, expected %0b", write ? "write" : "read", addr, err, expect_err
                 ));
    end else if (!write && !err && (rdata !== expect_rdata)) begin
      bench.fail($sformatf("read 0x%05h: 0x%08h, expected 0x%08h", addr, rdata, expect_rdata));
    end
  endtask

  task automatic check_reg(input bit [ApbAddrW-1:0] addr, input bit [31:0] value);
    expect_access(1'b0, addr, '0, '0, 1'b0, value);
  endtask

  task automatic write_reg(input bit [ApbAddrW-1:0] addr, input bit [31:0] value,
                           input bit expect_err);
    expect_access(1'b1, addr, value, '1, expect_err, '0);
  endtask

  task automatic check_words(input int unsigned chan, input bit [31:0] words[16]);
    for (int index = 0; index < CfgRegs; index++) begin
      check_reg(bench.chan_reg(chan, index), words[index]);
    end
  endtask

  bit flipping = 1'b0;

  task automatic flip(input int unsigned chan);
    flipping = 1'b1;
    bank.active[chan] <= ~bank.active[chan];
    bank.flip_valid <= 1'b1;
    bank.flip_chan <= ChanW'(chan);
    bank.copy_valid <= 1'b1;
    bank.copy_chan <= ChanW'(chan);
    @(posedge clk);
    flipping = 1'b0;
  endtask

  // One window on the active bank, checked against the reference
  task automatic check_window(input int unsigned chan, input ref_cfg_t cfg);
    bit [WindowChips-1:0] chips;
    bit wrap;
    int unsigned wrap_off;
    ref_state_t next;
    ref_state_t base;
    base = ref_state_at(cfg, 0, cfg.code_len - 50, 0);
    ref_window(cfg, base, 100, chips, wrap, wrap_off, next);
    chip0.req_valid <= 1'b1;
    chip0.req.chan <= ChanW'(chan);
    chip0.req.bank <= bank.active[chan];
    chip0.req.base <= ref_pack(base);
    chip0.req.advance <= WinOffW'(100);
    do begin
      @(posedge clk);
    end while (!chip0.req_ready);
    chip0.req_valid <= 1'b0;
    do begin
      @(posedge clk);
    end while (!chip0.rsp_valid);
    checks++;
    if ((chip0.rsp.chips !== chips) || (chip0.rsp.next !== ref_pack(next))) begin
      bench.fail($sformatf("chan %0d window %h, expected %h", chan, chip0.rsp.chips, chips));
    end
  endtask

  initial begin
    ref_cfg_t cfg;
    bit [31:0] defaults[16];
    bit [31:0] words[16];
    bit [255:0] bits;
    int unsigned last;
    last = NumChannels - 1;
    ref_cfg_words(ref_default_cfg(), defaults);
    repeat (4) @(posedge clk);

    // Access in the first cycle after reset, then reset values
    rst_n <= 1'b1;
    check_reg(bench.chan_reg(0, 0), 0);
    check_words(0, defaults);
    check_words(last, defaults);

    // Every register written and read back, partial strobes on one
    cfg = ref_default_cfg();
    cfg.combine = 1;
    cfg.galois_b = 1;
    cfg.code_len = 10230;
    cfg.mem_base = 1000;
    cfg.fb_a = 'h2b71;
    cfg.out_a = 'h1001;
    cfg.seed_a = 'h3fff;
    cfg.reset_a = 8;
    cfg.fb_b = 'h0403;
    cfg.out_b = 'h0400;
    cfg.seed_b = 'h0001;
    cfg.reset_b = 'h3fff;
    cfg.sec_len = 100;
    cfg.sec_code = {28'd0, 4'ha, 32'h1234_5678, 32'h9abc_def0, 32'h0f1e_2d3c};
    ref_cfg_words(cfg, words);
    for (int index = 0; index < CfgRegs; index++) begin
      write_reg(bench.chan_reg(last, index), words[index], 1'b0);
    end
    check_words(last, words);
    expect_access(1'b1, bench.chan_reg(last, 12), 32'haa55_cc33, 4'b0101, 1'b0, '0);
    words[12] = {words[12][31:24], 8'h55, words[12][15:8], 8'h33};
    check_reg(bench.chan_reg(last, 12), words[12]);
    cfg.sec_code[31:0] = words[12];

    // Illegal values answer PSLVERR and change nothing
    write_reg(bench.chan_reg(last, 1), 1022, 1'b1);
    write_reg(bench.chan_reg(last, 1), 10231, 1'b1);
    write_reg(bench.chan_reg(last, 1), 0, 1'b1);
    write_reg(bench.chan_reg(last, 6), 7, 1'b1);
    write_reg(bench.chan_reg(last, 10), 0, 1'b1);
    write_reg(bench.chan_reg(last, 11), 0, 1'b1);
    write_reg(bench.chan_reg(last, 11), 101, 1'b1);
    write_reg(bench.chan_reg(last, 0), 32'h10, 1'b1);
    write_reg(bench.chan_reg(last, 2), 32'h400, 1'b1);
    write_reg(bench.chan_reg(last, 3), 32'h4000, 1'b1);
    write_reg(bench.chan_reg(last, 15), 32'h10, 1'b1);
    // Memory source with the code running past the RAM end
    write_reg(bench.chan_reg(last, 0), 32'h1, 1'b1);
    write_reg(bench.chan_reg(last, 1), 1023, 1'b0);
    write_reg(bench.chan_reg(last, 2), 1020, 1'b0);
    write_reg(bench.chan_reg(last, 0), 32'h1, 1'b0);
    write_reg(bench.chan_reg(last, 1), 1025, 1'b1);
    write_reg(bench.chan_reg(last, 2), 1021, 1'b1);
    words[0] = 1;
    words[1] = 1023;
    words[2] = 1020;
    check_words(last, words);

    // Addresses outside the part
    expect_access(1'b0, bench.chan_reg(0, 0) + 1, '0, '0, 1'b1, '0);
    expect_access(1'b1, bench.chan_reg(0, 0) + 2, 0, '1, 1'b1, '0);
    expect_access(1'b0, ChanBase + 'h3c, '0, '0, 1'b1, '0);
    expect_access(1'b0, ChanBase + 'h80, '0, '0, 1'b1, '0);
    expect_access(1'b0, ChanBase + ApbAddrW'(NumChannels * 'h100 + 'h40), '0, '0, 1'b1, '0);
    expect_access(1'b0, 20'h30000, '0, '0, 1'b1, '0);
    expect_access(1'b0, CodeBase + 2, '0, '0, 1'b1, '0);

    // Code RAM words, full and partial
    for (int word = 0; word < 4; word++) begin
      bits = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      for (int lane = 0; lane < 8; lane++) begin
        write_reg(CodeBase + ApbAddrW'((word * 8 + lane) * 4), bits[lane*32+:32], 1'b0);
      end
      ref_ram[word] = bits;
    end
    expect_access(1'b1, CodeBase + ApbAddrW'((2 * 8 + 5) * 4), 32'hdead_beef, 4'b1001, 1'b0, '0);
    ref_ram[2][5*32+24+:8] = 8'hde;
    ref_ram[2][5*32+:8] = 8'hef;
    expect_access(1'b1, CodeBase + 20'h7ffc, 32'h0bad_f00d, 4'b1111, 1'b0, '0);
    ref_ram[1023][7*32+:32] = 32'h0bad_f00d;
    for (int word = 0; word < 4; word++) begin
      for (int lane = 0; lane < 8; lane++) begin
        check_reg(CodeBase + ApbAddrW'((word * 8 + lane) * 4), ref_ram[word][lane*32+:32]);
      end
    end
    check_reg(CodeBase + 20'h7ffc, 32'h0bad_f00d);

    // Start-like flip: the written shadow becomes active and is copied forward
    write_reg(bench.chan_reg(last, 0), 32'h2, 1'b0);
    write_reg(bench.chan_reg(last, 2), 0, 1'b0);
    cfg.memory   = 0;
    cfg.galois_b = 0;
    cfg.mem_base = 0;
    cfg.code_len = 1023;
    ref_cfg_words(cfg, words);
    for (int chan = 0; chan < 4; chan++) begin
      flip(chan);
    end
    flip(last);
    write_reg(bench.chan_reg(last, 5), 'h1111, 1'b1);
    repeat (40) @(posedge clk);
    check_words(last, words);
    check_window(last, cfg);
    write_reg(bench.chan_reg(last, 5), 'h1111, 1'b0);
    check_reg(bench.chan_reg(last, 5), 'h1111);
    check_window(last, cfg);
    check_words(0, defaults);

    // Memory code window after the loads above
    cfg = ref_default_cfg();
    cfg.memory = 1;
    cfg.sec_len = 4;
    cfg.sec_code = 128'b0101;
    ref_cfg_words(cfg, words);
    for (int index = 0; index < CfgRegs; index++) begin
      write_reg(bench.chan_reg(1, index), words[index], 1'b0);
    end
    flip(1);
    repeat (10) @(posedge clk);
    check_window(1, cfg);

    // Inside the copy-forward window a shadow read answers and a shadow write does not
    for (int chan = 0; chan < 4; chan++) begin
      flip(chan);
    end
    flip(last);
    begin
      bit [31:0] rdata;
      bit err;
      bench.u_master.access(1'b0, bench.chan_reg(last, 5), '0, '0, rdata, err);
      checks++;
      if (err !== 1'b0) bench.fail("shadow read during the copy answered PSLVERR");
    end
    write_reg(bench.chan_reg(last, 5), 'h2222, 1'b1);
    repeat (40) @(posedge clk);
    check_reg(bench.chan_reg(last, 5), 'h1111);

    // Reset with an access waiting, which completes after reset on reset values
    fork
      check_reg(bench.chan_reg(1, 0), 0);
      begin
        rst_n <= 1'b0;
        bank.active <= '0;
        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    check_words(1, defaults);

    $display("register checks %0d", checks);
    bench.finish();
  end

  // Flip release
  // The pulses end on the falling edge unless the next flip began on the same rising edge. Ending
  // them in the task fails under Verilator, which commits a clear and a set of one signal made in
  // one step inside a loop in source order.
  always @(negedge clk) begin
    if (!flipping && bank.flip_valid) begin
      bank.flip_valid <= 1'b0;
      bank.copy_valid <= 1'b0;
    end
  end

endmodule

// Code generator and register master with the helpers its unit tests share
module lfg_tb_code_gen_bench
  import lfg_pkg::*;
  import lfg_tb_code_ref_pkg::*;
#(
    parameter int unsigned Watchdog = 1_000_000
) (
    input logic clk,
    input logic rst_n,
    lfg_chip_if chip0,
    lfg_chip_if chip1,
    lfg_seek_if seek,
    lfg_fill_if fill,
    lfg_bank_if bank,
    lfg_reg_if reg_bus
);

  localparam int unsigned CfgRegs = 16;
  localparam int unsigned CodeSet = 8;
  localparam int unsigned ChanStride = 'h100;
  localparam bit [ApbAddrW-1:0] ChanBase = 20'h10000;
  localparam int unsigned CodeOffset = 'h40;
  localparam bit [ApbAddrW-1:0] CodeBase = 20'h20000;
  localparam int unsigned WordLanes = 8;

  int unsigned errors = 0;

  lfg_code_query_if query ();

  lfg_code_gen dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .chip0  (chip0),
      .chip1  (chip1),
      .seek   (seek),
      .fill   (fill),
      .bank   (bank),
      .reg_bus(reg_bus),
      .query  (query)
  );

  lfg_tb_reg_master u_master (
      .clk(clk),
      .bus(reg_bus)
  );

  // Idle requests and watchdog, called from the test's own processes
  function automatic void idle();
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
    bank.copy_valid = 1'b0;
    bank.copy_chan = '0;
    bank.lock = '0;
    query.req = 1'b0;
    query.chan = '0;
    query.bank = 1'b0;
  endfunction

  function automatic void watchdog(input int unsigned cycle);
    if (cycle > Watchdog) begin
      $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    end
  endfunction

  function automatic void fail(input string message);
    $error("%s", message);
    errors++;
  endfunction

  // Register helpers
  function automatic bit [ApbAddrW-1:0] chan_reg(input int unsigned chan, input int unsigned index);
    return ChanBase + ApbAddrW'(chan * ChanStride + CodeOffset + 4 * index);
  endfunction

  task automatic reg_write(input bit [ApbAddrW-1:0] addr, input bit [31:0] value,
                           input bit expect_err = 1'b0);
    bit err;
    u_master.write(addr, value, err);
    if (err != expect_err) begin
      fail($sformatf("write 0x%05h = 0x%08h: err %0b, expected %0b", addr, value, err, expect_err));
    end
  endtask

  // Code RAM words through the register window, mirrored in the reference
  task automatic load_code_word(input int unsigned word, input bit [255:0] bits);
    for (int lane = 0; lane < WordLanes; lane++) begin
      reg_write(CodeBase + ApbAddrW'((word * WordLanes + lane) * 4), bits[lane*32+:32], 1'b0);
    end
    ref_ram[word] = bits;
  endtask

  task automatic load_random_words(input int unsigned first, input int unsigned count);
    for (int unsigned word = first; word < first + count; word++) begin
      load_code_word(
          word, {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end
  endtask

  task automatic program_cfg(input int unsigned chan, input ref_cfg_t cfg);
    bit [31:0] words[CfgRegs];
    ref_cfg_words(cfg, words);
    // Lengths before the base so the memory fit check sees the final pair
    reg_write(chan_reg(chan, 1), words[1]);
    for (int index = 0; index < CfgRegs; index++) begin
      if (index != 1) begin
        reg_write(chan_reg(chan, index), words[index]);
      end
    end
  endtask

  // Random LFSR code. A nonzero sec_len fixes the secondary length, and with
  // often_1023 half of the codes are 1,023 chips long.
  function automatic ref_cfg_t random_lfsr(input bit often_1023 = 1'b0,
                                           input int unsigned sec_len = 0);
    ref_cfg_t cfg;
    cfg = ref_default_cfg();
    cfg.combine = $urandom_range(1);
    cfg.galois_a = $urandom_range(1);
    cfg.galois_b = $urandom_range(1);
    if (often_1023 && $urandom_range(1)) cfg.code_len = 1023;
    else cfg.code_len = $urandom_range(10230, 1023);
    cfg.fb_a = $urandom_range('h3fff) | 'h2000;
    cfg.fb_b = $urandom_range('h3fff);
    cfg.out_a = $urandom_range('h3fff);
    cfg.out_b = $urandom_range('h3fff);
    cfg.seed_a = $urandom_range('h3fff);
    cfg.seed_b = $urandom_range('h3fff);
    cfg.reset_a = $urandom_range(1) ? $urandom_range(40, 8) : $urandom_range('h3fff, 8);
    cfg.reset_b = $urandom_range('h3fff, 8);
    cfg.sec_len = (sec_len != 0) ? sec_len : $urandom_range(100, 1);
    cfg.sec_code = {$urandom, $urandom, $urandom, $urandom} & ((128'd1 << cfg.sec_len) - 1);
    return cfg;
  endfunction

  // Five fixed codes (C/A, L5-like Fibonacci and Galois, short Galois, memory) and three random ones
  function automatic void code_set(output ref_cfg_t cfgs[CodeSet]);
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
    for (int chan = 5; chan < CodeSet; chan++) begin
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

  // Verdict, with any test-specific condition in passed
  task automatic finish(input bit passed = 1'b1);
    if (passed && (errors == 0) && (u_master.errors == 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors + u_master.errors);
      $fatal(1, "TEST FAILED");
    end
    $finish;
  endtask

endmodule

// Code generator against the transaction model: windows on both ports, seeks, banks and registers
module tb_code_gen;
  import lfg_pkg::*;

  localparam int unsigned RspLimit = 32;
  localparam int unsigned SeekLimit = 4000;

  typedef struct {
    logic [ChanW-1:0]       chan;
    logic                   bank;
    code_state_t            base;
    logic [WinOffW-1:0]     advance;
    logic [WindowChips-1:0] chips;
    logic                   wrap;
    logic [WinOffW-1:0]     wrap_off;
    code_state_t            next;
    int                     line;
  } window_case_t;

  typedef struct {
    logic [ChanW-1:0]   chan;
    logic               bank;
    logic [ChipW-1:0]   chip;
    logic [SecIdxW-1:0] sec;
    logic [PeriodW-1:0] period;
    logic [39:0]        advance;
    logic               err;
    code_state_t        base;
    int                 line;
  } seek_case_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   checks = 0;
  bit   quiet_after_reset = 1'b0;
  bit   resets_done = 1'b0;

  always #1.111 clk = ~clk;

  lfg_chip_if chip0 ();
  lfg_chip_if chip1 ();
  lfg_seek_if seek ();
  lfg_bank_if bank ();
  lfg_reg_if reg_bus ();

  lfg_tb_code_gen_host dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .chip0  (chip0),
      .chip1  (chip1),
      .seek   (seek),
      .bank   (bank),
      .reg_bus(reg_bus)
  );

  window_case_t port_cases[2] [$];
  seek_case_t   seek_cases[$];

  task automatic load_requests(input string path, input bit replace);
    int fd;
    int line = 0;
    string where;
    string kind;
    int port;
    window_case_t wc;
    seek_case_t sc;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if (replace) begin
      port_cases[0].delete();
      port_cases[1].delete();
      seek_cases.delete();
    end
    while ($fscanf(
        fd, "%s %d", kind, port
    ) == 2) begin
      line++;
      where = $sformatf("requests.txt line %0d", line);
      if (kind == "C") begin
        wc.chan = dut.next_hex(fd, where);
        wc.bank = dut.next_hex(fd, where);
        wc.base = dut.next_code_state(fd, where);
        wc.advance = dut.next_hex(fd, where);
        wc.chips = dut.next_hex(fd, where);
        wc.wrap = dut.next_hex(fd, where);
        wc.wrap_off = dut.next_hex(fd, where);
        wc.next = dut.next_code_state(fd, where);
        wc.line = line;
        port_cases[port].push_back(wc);
      end else begin
        sc.chan = dut.next_hex(fd, where);
        sc.bank = dut.next_hex(fd, where);
        sc.chip = dut.next_hex(fd, where);
        sc.sec = dut.next_hex(fd, where);
        sc.period = dut.next_hex(fd, where);
        sc.advance = dut.next_hex(fd, where);
        sc.err = dut.next_hex(fd, where);
        sc.base = dut.next_code_state(fd, where);
        sc.line = line;
        seek_cases.push_back(sc);
      end
    end
    $fclose(fd);
  endtask

  function automatic string state_text(code_state_t state);
    return $sformatf(
        "period %h chip %h sec %h lfsr %h %h count %h %h",
        state.period,
        state.chip,
        state.sec,
        state.lfsr_a,
        state.lfsr_b,
        state.count_a,
        state.count_b
    );
  endfunction

  function automatic int compare_state(string what, int line, code_state_t expected,
                                       code_state_t seen);
    if (expected === seen) return 0;
    $error("line %0d %s: expected %s, seen %s", line, what, state_text(expected), state_text(seen));
    return 1;
  endfunction

  // Window port driver and checker, at most two requests outstanding
  task automatic drive_port(int port);
    window_case_t sent[$];
    int age[$];
    int outstanding = 0;
    int done = 0;
    int total = port_cases[port].size();
    fork
      begin : send
        for (int k = 0; k < total; k++) begin
          chip_req_t req;
          int gap;
          gap = $urandom_range(0, 3);
          // The valid is cleared only where the port goes idle, and ahead of the next set in the
          // source, because Verilator commits two writes of one step in source order
          if (outstanding >= 2 || gap != 0) begin
            if (port == 0) chip0.req_valid <= 1'b0;
            else chip1.req_valid <= 1'b0;
            while (outstanding >= 2) @(posedge clk);
            repeat (gap) @(posedge clk);
          end
          req = '0;
          req.chan = port_cases[port][k].chan;
          req.bank = port_cases[port][k].bank;
          req.base = port_cases[port][k].base;
          req.advance = port_cases[port][k].advance;
          if (port == 0) begin
            chip0.req_valid <= 1'b1;
            chip0.req <= req;
            do @(posedge clk); while (!chip0.req_ready);
          end else begin
            chip1.req_valid <= 1'b1;
            chip1.req <= req;
            do @(posedge clk); while (!chip1.req_ready);
          end
          sent.push_back(port_cases[port][k]);
          age.push_back(0);
          outstanding++;
        end
        if (port == 0) chip0.req_valid <= 1'b0;
        else chip1.req_valid <= 1'b0;
      end
      begin : receive
        while (done < total) begin
          logic valid;
          chip_window_t rsp;
          @(posedge clk);
          foreach (age[k]) age[k]++;
          valid = (port == 0) ? chip0.rsp_valid : chip1.rsp_valid;
          rsp   = (port == 0) ? chip0.rsp : chip1.rsp;
          if (age.size() != 0 && age[0] > RspLimit + 1) begin
            $error("port %0d line %0d: no response within %0d cycles", port, sent[0].line,
                   RspLimit);
            errors++;
            void'(sent.pop_front());
            void'(age.pop_front());
            outstanding--;
            done++;
          end
          if (!valid) continue;
          if (sent.size() == 0) begin
            $error("port %0d: response with no request outstanding", port);
            errors++;
            continue;
          end
          begin
            window_case_t wc = sent.pop_front();
            void'(age.pop_front());
            checks++;
            if (rsp.chips !== wc.chips) begin
              $error("port %0d line %0d chips: expected %h, seen %h", port, wc.line, wc.chips,
                     rsp.chips);
              errors++;
            end
            if (rsp.wrap !== wc.wrap || rsp.wrap_off !== wc.wrap_off) begin
              $error("port %0d line %0d wrap: expected %0b at %0d, seen %0b at %0d", port, wc.line,
                     wc.wrap, wc.wrap_off, rsp.wrap, rsp.wrap_off);
              errors++;
            end
            errors += compare_state($sformatf("port %0d next", port), wc.line, wc.next, rsp.next);
            outstanding--;
            done++;
          end
        end
      end
    join
  endtask

  // Seek path, one request at a time beside the window traffic
  task automatic drive_seeks();
    foreach (seek_cases[k]) begin
      int waited = 0;
      repeat ($urandom_range(0, 20)) @(posedge clk);
      seek.req_valid <= 1'b1;
      seek.chan <= seek_cases[k].chan;
      seek.bank <= seek_cases[k].bank;
      seek.chip <= seek_cases[k].chip;
      seek.sec <= seek_cases[k].sec;
      seek.period <= seek_cases[k].period;
      seek.advance <= seek_cases[k].advance;
      do @(posedge clk); while (!seek.req_ready);
      seek.req_valid <= 1'b0;
      do begin
        @(posedge clk);
        waited++;
      end while (!seek.rsp_valid && waited < SeekLimit);
      checks++;
      if (!seek.rsp_valid) begin
        $error("seek line %0d: no response within %0d cycles", seek_cases[k].line, SeekLimit);
        errors++;
      end else if (seek.rsp_err !== seek_cases[k].err) begin
        $error("seek line %0d: error flag %0b, expected %0b", seek_cases[k].line, seek.rsp_err,
               seek_cases[k].err);
        errors++;
      end else begin
        errors += compare_state("seek", seek_cases[k].line, seek_cases[k].base, seek.rsp_base);
      end
    end
  endtask

  // Core reset with a window and a seek in progress. Neither may answer afterwards, both banks
  // return to reset values, the code RAM keeps its contents, and the first register access and
  // the first request after the reset are served normally.
  task automatic reset_under_traffic();
    chip_req_t req;
    req = '0;
    req.chan = 7'd6;
    req.bank = 1'b1;
    req.advance = 8'd150;
    seek.req_valid <= 1'b1;
    seek.chan <= 7'd4;
    seek.bank <= 1'b1;
    seek.chip <= '0;
    seek.sec <= '0;
    seek.period <= '0;
    seek.advance <= 40'hff_ffff_ffff;
    chip0.req_valid <= 1'b1;
    chip0.req <= req;
    fork
      begin
        do @(posedge clk); while (!seek.req_ready);
        seek.req_valid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!chip0.req_ready);
        chip0.req_valid <= 1'b0;
      end
    join
    repeat (2) @(posedge clk);
    rst_n <= 1'b0;
    bank.active <= '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    quiet_after_reset = 1'b1;
    dut.run_setup("after_reset.txt");
    load_requests("after_requests.txt", 1'b1);
    quiet_after_reset = 1'b0;
    drive_port(0);
  endtask

  always @(posedge clk) begin
    if (quiet_after_reset && (chip0.rsp_valid || seek.rsp_valid)) begin
      $error("a response after the reset to a request taken before it");
      errors++;
    end
    if (!rst_n && (chip0.req_ready || chip1.req_ready || seek.req_ready) && resets_done) begin
      $error("a request port ready during reset");
      errors++;
    end
  end

  initial begin
    dut.idle();
    load_requests("requests.txt", 1'b0);
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    dut.run_setup("setup.txt");
    fork
      drive_port(0);
      drive_port(1);
      drive_seeks();
    join
    $display("code_gen_model: %0d windows, %0d seeks before the reset",
             port_cases[0].size() + port_cases[1].size(), seek_cases.size());
    resets_done = 1'b1;
    reset_under_traffic();
    repeat (10) @(posedge clk);
    errors += dut.errors;
    checks += dut.checks;
    $display("code_gen_model: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $error("%0d mismatches", errors);
    end
    $finish;
  end

  initial begin
    #20ms;
    $display("TEST FAILED");
    $fatal(1, "time-out");
  end
endmodule

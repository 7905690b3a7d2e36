// Gain loop testbench: one band's gain block closed through a front end model
//
// We play the sample domain (tick counter, quantizer under the port's gain word,
// 64-sample packing) and the ring writer (tag checks, restarts, block
// completions and stamps) around one lfg_sample_gain. The run folder holds the
// sample levels, the threshold table, a script of register accesses, resets and
// clock stops anchored to delivered words, and the port word expected at every
// sample, all written by dv/tests/gain_case.py from the transaction model.
`timescale 1ns / 1ps
module lfg_tb_gain;
  import lfg_pkg::*;

  localparam int unsigned MaxSamples = 1 << 20;
  localparam int unsigned MaxCommands = 4096;
  localparam int unsigned PreRoll = 20;
  localparam int unsigned InitialCoreReset = 100;
  localparam int unsigned WordSpacing = 4;
  localparam int unsigned SampleInWordW = $clog2(SamplesPerWord);
  localparam int unsigned WordNumW = TickW - SampleInWordW;
  localparam realtime SmpHalf = 12.219ns;
  localparam realtime CoreHalf = 1.111ns;

  // Script operations and anchors
  localparam int unsigned OpWrite = 1;
  localparam int unsigned OpRead = 2;
  localparam int unsigned OpCoreReset = 3;
  localparam int unsigned OpStop = 4;
  localparam int unsigned OpSmpReset = 5;
  localparam int unsigned OpDrop = 6;
  localparam int unsigned OpEnd = 7;
  localparam int unsigned AnchorWord = 0;
  localparam int unsigned AnchorStream = 1;

  logic              clk;
  logic              smp_clk;
  logic              rst_n;
  logic              smp_rst_n;
  logic [ TickW-1:0] smp_tick;
  logic              word_valid;
  logic [ WordW-1:0] word;
  logic [ TickW-1:0] word_tick;
  logic              restart;
  logic              time_lost;
  logic              blk_done;
  logic [BlockW-1:0] blk_num;
  logic              stamp_ok;
  logic [BlockW-1:0] stamp_blk;
  logic              limit_set;
  logic [       7:0] gain;

  lfg_reg_if reg_bus ();

  lfg_sample_gain dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .smp_clk   (smp_clk),
      .smp_rst_n (smp_rst_n),
      .smp_tick  (smp_tick),
      .word_valid(word_valid),
      .word      (word),
      .word_tick (word_tick),
      .restart   (restart),
      .time_lost (time_lost),
      .blk_done  (blk_done),
      .blk_num   (blk_num),
      .stamp_ok  (stamp_ok),
      .stamp_blk (stamp_blk),
      .reg_bus   (reg_bus),
      .limit_set (limit_set),
      .gain      (gain)
  );

  lfg_tb_watchdog u_watchdog (.clk(smp_clk));

  int unsigned errors = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Case files
  logic        [     31:0] levels     [MaxSamples];
  logic        [     31:0] expect_port[MaxSamples];
  logic        [     19:0] thresholds [       256];
  int unsigned             samples;
  logic        [TickW-1:0] tick_start;

  typedef struct {
    int unsigned     op;
    int unsigned     anchor;
    longint unsigned a1;
    longint unsigned a2;
    longint unsigned offset;
    longint unsigned p1;
    longint unsigned p2;
    longint unsigned p3;
    longint unsigned p4;
  } command_t;

  command_t        commands     [$];
  longint unsigned smp_reset_at [$];
  longint unsigned smp_reset_len[$];
  longint unsigned drops        [$];
  longint          end_sample;

  function automatic longint unsigned word_key(input longint unsigned epoch,
                                               input longint unsigned number);
    return (epoch << WordNumW) | number;
  endfunction

  initial begin
    int       file;
    int       got;
    command_t command;
    tick_start = '0;
    void'($value$plusargs("TICK_START=%h", tick_start));
    $readmemh("levels.hex", levels);
    $readmemh("expect_port.hex", expect_port);
    $readmemh("gain_threshold.hex", thresholds);
    end_sample = -1;
    file = $fopen("script.txt", "r");
    if (file == 0) begin
      $fatal(1, "no script.txt in the run folder");
    end
    while (!$feof(
        file
    )) begin
      got = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h\n",
          command.op,
          command.anchor,
          command.a1,
          command.a2,
          command.offset,
          command.p1,
          command.p2,
          command.p3,
          command.p4
      );
      if (got == 9) begin
        case (command.op)
          OpSmpReset: begin
            smp_reset_at.push_back(command.a1);
            smp_reset_len.push_back(command.p1);
          end
          OpDrop:  drops.push_back(word_key(command.a1, command.a2));
          OpEnd:   end_sample = longint'(command.a1);
          default: commands.push_back(command);
        endcase
      end else if (got > 0) begin
        $fatal(1, "script.txt: a line with %0d fields", got);
      end
    end
    $fclose(file);
    if (end_sample <= 0) begin
      $fatal(1, "script.txt: no end line");
    end
    samples = int'(end_sample);
  end

  // Clocks, 450 MHz and 40.92 MHz. The core clock can be stopped low.
  bit core_run = 1'b1;

  initial clk = 1'b0;
  always begin
    #CoreHalf;
    if (core_run || clk) begin
      clk = !clk;
    end
  end

  initial smp_clk = 1'b0;
  always #SmpHalf smp_clk = !smp_clk;

  // Sample domain: stream position, resets, tick counter and packing
  typedef struct {
    longint unsigned epoch;
    logic [TickW-1:0] tag;
    logic [SignWordW-1:0] signs;
    logic [SignWordW-1:0] mags;
    longint unsigned ready;
  } pushed_t;

  pushed_t                         fifo                        [$];
  longint                          stream = -longint'(PreRoll);
  longint unsigned                 epoch = 0;
  longint unsigned                 compared = 0;
  logic            [SignWordW-1:0] pack_signs;
  logic            [SignWordW-1:0] pack_mags;
  longint unsigned                 core_cycle = 0;
  bit                              passed_end = 1'b0;

  function automatic bit in_smp_reset(input longint index);
    if (index <= 0) begin
      return 1'b1;
    end
    foreach (smp_reset_at[entry]) begin
      if (index >= longint'(smp_reset_at[entry])
          && index < longint'(smp_reset_at[entry] + smp_reset_len[entry])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  initial smp_rst_n = 1'b0;

  always @(posedge smp_clk) begin
    logic [TickW-1:0] tick_next;
    logic signed [15:0] value_i;
    logic signed [15:0] value_q;
    int unsigned position;
    logic [19:0] threshold;
    logic [31:0] expected;

    tick_next = smp_rst_n ? smp_tick + 1'b1 : tick_start;
    if (stream > 0 && in_smp_reset(stream) && !in_smp_reset(stream - 1)) begin
      epoch++;
    end

    if (stream >= 0 && stream < longint'(samples)) begin
      // The sample of this edge under the word the port held before it
      expected = expect_port[stream];
      if (gain !== expected[7:0] && !(expected[16] && gain === expected[15:8])) begin
        fail($sformatf(
             "sample %0d: port word %0d, expected %0d%s",
             stream,
             gain,
             expected[7:0],
             expected[16] ? $sformatf(
                 " or %0d", expected[15:8]
             ) : ""
             ));
      end
      compared++;
      value_i   = levels[stream][31:16];
      value_q   = levels[stream][15:0];
      threshold = thresholds[gain];
      position  = int'(tick_next[SampleInWordW-1:0]);
      pack_signs[2*position]   = value_i < 0;
      pack_signs[2*position+1] = value_q < 0;
      pack_mags[2*position]    = (value_i < 0 ? -int'(value_i) : int'(value_i)) >= int'(threshold);
      pack_mags[2*position+1]  = (value_q < 0 ? -int'(value_q) : int'(value_q)) >= int'(threshold);
      if (position == SamplesPerWord - 1) begin
        pushed_t entry;
        entry.epoch = epoch;
        entry.tag   = tick_next - TickW'(SamplesPerWord - 1);
        entry.signs = pack_signs;
        entry.mags  = pack_mags;
        // The FIFO and the ring writer take 8 to 40 core cycles. Words that
        // queue up behind a stopped core clock are all ready when it runs
        // again and go four cycles apart.
        entry.ready = core_cycle + 8 + $urandom_range(32);
        // The FIFO takes nothing while the core side is in reset
        if (rst_n === 1'b1) begin
          fifo.push_back(entry);
        end
      end
    end
    if (stream == longint'(samples)) begin
      passed_end = 1'b1;
    end

    smp_tick  <= tick_next;
    smp_rst_n <= !in_smp_reset(stream + 1);
    stream++;
  end

  // Ring writer model
  bit                           synced = 1'b0;
  logic            [ TickW-1:0] expected_tag;
  longint unsigned              restart_after = 0;
  bit                           restart_armed = 1'b0;
  longint unsigned              last_word_cycle = 0;
  bit                           completed_q = 1'b0;
  logic            [BlockW-1:0] last_blk_q;
  bit                           blk_done_next = 1'b0;
  logic            [BlockW-1:0] blk_num_next;
  int unsigned                  lost_wait = 0;
  longint unsigned              delivered            [longint unsigned];

  assign stamp_ok  = completed_q && !time_lost;
  assign stamp_blk = last_blk_q + BlockW'(2);

  initial begin
    word_valid = 1'b0;
    restart    = 1'b0;
    time_lost  = 1'b0;
    blk_done   = 1'b0;
    blk_num    = '0;
    word       = '0;
    word_tick  = '0;
    last_blk_q = '0;
  end

  function automatic bit dropped(input longint unsigned key);
    foreach (drops[index]) begin
      if (drops[index] == key) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    pushed_t         head;
    longint unsigned key;
    bit              deliver;

    core_cycle++;
    word_valid <= 1'b0;
    restart    <= 1'b0;
    time_lost  <= 1'b0;
    blk_done   <= blk_done_next;
    blk_num    <= blk_num_next;
    blk_done_next = 1'b0;
    if (blk_done) begin
      completed_q <= 1'b1;
      last_blk_q  <= blk_num;
    end

    if (rst_n !== 1'b1) begin
      synced = 1'b0;
      fifo.delete();
      completed_q <= 1'b0;
    end else if (lost_wait != 0) begin
      lost_wait--;
    end else if (fifo.size() != 0 && core_cycle >= last_word_cycle + WordSpacing) begin
      head = fifo[0];
      key  = word_key(head.epoch, head.tag[TickW-1:SampleInWordW]);
      if (core_cycle >= head.ready) begin
        deliver = 1'b0;
        if (dropped(key)) begin
          void'(fifo.pop_front());
        end else if (synced) begin
          if (head.tag == expected_tag) begin
            deliver = 1'b1;
          end else begin
            time_lost <= 1'b1;
            synced = 1'b0;
            completed_q <= 1'b0;
            lost_wait = 3;
          end
        end else if (head.tag[SampleInBlockW-1:0] == '0 && key >= restart_after) begin
          deliver = 1'b1;
          restart <= 1'b1;
          synced = 1'b1;
          restart_armed = 1'b0;
          completed_q <= 1'b0;
        end else begin
          if (restart_armed && key > restart_after && head.epoch == (restart_after >> WordNumW)) begin
            fail($sformatf("restart word %0d never came", restart_after & ((64'd1 << WordNumW) - 1)
                 ));
          end
          void'(fifo.pop_front());
        end
        if (deliver) begin
          void'(fifo.pop_front());
          word_valid <= 1'b1;
          word       <= {head.mags, head.signs};
          word_tick  <= head.tag;
          expected_tag = head.tag + TickW'(SamplesPerWord);
          last_word_cycle = core_cycle;
          delivered[key] = core_cycle;
          if (head.tag[SampleInBlockW-1:SampleInWordW] == '1) begin
            blk_done_next = 1'b1;
            blk_num_next  = head.tag[TickW-1:SampleInBlockW];
          end
        end
      end
    end
  end

  // Script. Each step waits for an edge and a moment more, so the cycle count
  // is settled, and drives its request for the whole cycle it names.
  localparam realtime Settle = 0.1ns;

  task automatic next_cycle();
    @(posedge clk);
    #Settle;
  endtask

  task automatic wait_anchor(input command_t command);
    longint unsigned key;
    longint unsigned start;
    if (command.anchor == AnchorWord) begin
      key = word_key(command.a1, command.a2);
      while (!delivered.exists(
          key
      )) begin
        next_cycle();
      end
      start = delivered[key];
    end else begin
      while (stream <= longint'(command.a1)) begin
        next_cycle();
      end
      start = core_cycle;
    end
    if (core_cycle > start + command.offset) begin
      fail($sformatf(
           "script line for op %0d: anchor passed %0d cycles late",
           command.op,
           core_cycle - start - command.offset
           ));
    end
    while (core_cycle < start + command.offset) begin
      next_cycle();
    end
  endtask

  task automatic core_reset(input longint unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) next_cycle();
    rst_n = 1'b1;
  endtask

  task automatic access (input command_t command);
    bit [RegW-1:0] rdata;
    bit err;
    int unsigned waited;
    reg_bus.req = 1'b1;
    reg_bus.write = command.op == OpWrite;
    reg_bus.addr = ApbAddrW'(command.p1);
    reg_bus.wdata = command.op == OpWrite ? RegW'(command.p2) : '0;
    reg_bus.wstrb = command.op == OpWrite ? (RegW / 8)'(command.p3) : '0;
    waited = 0;
    do begin
      next_cycle();
      waited++;
      if (waited > 64) begin
        fail($sformatf("access to 0x%05h not acknowledged", command.p1));
        break;
      end
    end while (reg_bus.ack !== 1'b1);
    rdata = reg_bus.rdata;
    err   = reg_bus.err;
    // The request stays up to the end of the acknowledge cycle
    next_cycle();
    reg_bus.req = 1'b0;
    if (err != command.p4[0]) begin
      fail($sformatf(
           "%s 0x%05h after word %0d.%0d + %0d: PSLVERR %0d, expected %0d",
           command.op == OpWrite ? "write" : "read",
           command.p1,
           command.a1,
           command.a2,
           command.offset,
           err,
           command.p4[0]
           ));
    end
    if (command.op == OpRead && (rdata & RegW'(command.p3)) != (RegW'(command.p2) & RegW'(command.p3))) begin
      fail($sformatf(
           "read 0x%05h after word %0d.%0d + %0d: 0x%08h, expected 0x%08h under 0x%08h",
           command.p1,
           command.a1,
           command.a2,
           command.offset,
           rdata,
           command.p2,
           command.p3
           ));
    end
  endtask

  initial begin
    int unsigned accesses;
    accesses      = 0;
    reg_bus.req   = 1'b0;
    reg_bus.write = 1'b0;
    reg_bus.addr  = '0;
    reg_bus.wdata = '0;
    reg_bus.wstrb = '0;
    rst_n         = 1'b0;
    repeat (InitialCoreReset) next_cycle();
    rst_n = 1'b1;

    foreach (commands[index]) begin
      wait_anchor(commands[index]);
      case (commands[index].op)
        OpWrite, OpRead: begin
          access (commands[index]);
          accesses++;
        end
        OpCoreReset: begin
          // The length is copied first, because the forked call reads its
          // argument only once this thread has moved on
          automatic longint unsigned length = commands[index].p1;
          restart_after = word_key(commands[index].p2, commands[index].p3);
          restart_armed = 1'b1;
          fork
            core_reset(length);
          join_none
        end
        OpStop: begin
          core_run = 1'b0;
          #(SmpHalf * 2 * commands[index].p1);
          core_run = 1'b1;
        end
        default: fail($sformatf("script: unknown operation %0d", commands[index].op));
      endcase
    end

    while (!passed_end) begin
      @(posedge smp_clk);
    end
    $display(
        "gain bench: %0d samples compared, %0d script lines, %0d accesses, %0d words delivered",
        compared, commands.size(), accesses, delivered.size());
    if (compared != samples) begin
      fail($sformatf("%0d of %0d samples compared", compared, samples));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule

// Acquisition unit testbench: capture, search and result against the Python reference
module lfg_tb_acq;
  import lfg_pkg::*;

  localparam int unsigned MaxWords = 4096;
  localparam int unsigned MaxCodeWords = 1280;
  localparam int unsigned SearchLimit = 520000;
  localparam int unsigned WatchdogCycles = 6_000_000;
  localparam logic [ApbAddrW-1:0] Base = 20'h00600;
  localparam logic [ApbAddrW-1:0] RegCmd = Base + 20'h00;
  localparam logic [ApbAddrW-1:0] RegState = Base + 20'h04;
  localparam logic [ApbAddrW-1:0] RegTickLo = Base + 20'h08;
  localparam logic [ApbAddrW-1:0] RegSearchCfg = Base + 20'h10;
  localparam logic [ApbAddrW-1:0] RegCentre = Base + 20'h14;
  localparam logic [ApbAddrW-1:0] RegStep = Base + 20'h18;
  localparam logic [ApbAddrW-1:0] RegBins = Base + 20'h1c;
  localparam logic [ApbAddrW-1:0] RegFirst = Base + 20'h20;
  localparam logic [ApbAddrW-1:0] RegCount = Base + 20'h24;
  localparam logic [ApbAddrW-1:0] RegIntegration = Base + 20'h28;
  localparam logic [ApbAddrW-1:0] RegTag = Base + 20'h2c;
  localparam logic [ApbAddrW-1:0] RegAidCar = Base + 20'h30;
  localparam logic [ApbAddrW-1:0] RegAidCode = Base + 20'h34;
  localparam logic [ApbAddrW-1:0] RegAidOffset = Base + 20'h38;
  localparam logic [ApbAddrW-1:0] RegUsedCentre = Base + 20'h50;
  localparam logic [ApbAddrW-1:0] RegUsedFirst = Base + 20'h54;
  localparam logic [ApbAddrW-1:0] RegCycles = Base + 20'h58;
  localparam logic [ApbAddrW-1:0] RegHandover = Base + 20'h40;
  localparam logic [ApbAddrW-1:0] RegHoCodeNom = Base + 20'h44;
  localparam logic [ApbAddrW-1:0] RegHoAid = Base + 20'h48;
  localparam logic [ApbAddrW-1:0] RegHoPeriod = Base + 20'h4c;
  localparam int unsigned MaxHandovers = 8;
  localparam int unsigned ImageFields = 6;
  localparam int unsigned SnapNumLow = 232 - AxiDataW;
  localparam logic [RegW-1:0] AidBoth = 32'h0030_0000;
  localparam logic [ApbAddrW-1:0] RegResult = Base + 20'h80;
  localparam logic [RegW-1:0] CmdCapture = 32'h1;
  localparam logic [RegW-1:0] CmdSearch = 32'h2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  lfg_ring_status_if status ();
  lfg_fill_if fill ();
  lfg_rec_if rec ();
  lfg_reg_if reg_bus ();
  lfg_handover_if handover ();

  logic                               tap_valid;
  logic [NumBands-1:0][SignWordW-1:0] tap_words;
  logic [        31:0]                irq_set;

  lfg_acq u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .tap_valid(tap_valid),
      .tap_words(tap_words),
      .status   (status),
      .fill     (fill),
      .rec      (rec),
      .reg_bus  (reg_bus),
      .handover (handover),
      .irq_set  (irq_set)
  );

  lfg_tb_reg_master u_master (
      .clk(clk),
      .bus(reg_bus)
  );

  // Case files
  logic [SignWordW-1:0] words0[MaxWords];
  logic [SignWordW-1:0] words1[MaxWords];
  logic [7:0] code_words[MaxCodeWords];
  logic [7:0] code1_words[MaxCodeWords];
  int unsigned band;
  int unsigned word_count;
  int unsigned code_length;
  int unsigned mode;
  int unsigned bin_count;
  int unsigned first;
  int unsigned count;
  int unsigned integration;
  int unsigned tag;
  int unsigned centre;
  int unsigned step;
  logic [AxiDataW-1:0] expect_beat[2];
  int unsigned truth_phase;
  int truth_bin;
  string scenario;
  int unsigned errors = 0;
  int unsigned seen_done = 0;
  int unsigned seen_captured = 0;
  int unsigned seen_aborted = 0;
  int unsigned seen_failed = 0;
  int unsigned seen_handover = 0;
  longint unsigned cycle = 0;

  task automatic load_case();
    int file;
    int got;
    string line;
    file = $fopen("acq_setup.txt", "r");
    if (file == 0) begin
      $fatal(1, "acq_setup.txt is missing");
    end
    got = $fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d\n",
        word_count,
        code_length,
        mode,
        bin_count,
        first,
        count,
        integration,
        tag,
        centre,
        step
    );
    got += $fscanf(file, "%h\n", expect_beat[0]);
    got += $fscanf(file, "%h\n", expect_beat[1]);
    $fclose(file);
    if (got != 12) begin
      $fatal(1, "acq_setup.txt has %0d fields, not 12", got);
    end
    file = $fopen("acq_words.hex", "r");
    for (int word = 0; word < word_count; word++) begin
      got = $fscanf(file, "%h %h\n", words0[word], words1[word]);
    end
    $fclose(file);
    $readmemh("acq_code.hex", code_words);
    $readmemh("acq_code1.hex", code1_words);
    band = mode >> 8;
    mode = mode & 3;
    file = $fopen("acq_truth.txt", "r");
    got  = $fscanf(file, "%d %d\n", truth_phase, truth_bin);
    $fclose(file);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", WatchdogCycles);
      $display("TEST FAILED");
      $finish;
    end
    if (rst_n) begin
      seen_done     <= seen_done + irq_set[0];
      seen_captured <= seen_captured + irq_set[4];
      seen_aborted  <= seen_aborted + irq_set[5];
      seen_failed   <= seen_failed + irq_set[6];
      seen_handover <= seen_handover + irq_set[3];
    end
  end

  // Ring writer model
  logic [TickW-1:0] tick_base = '0;

  initial begin
    status.time_valid = 1'b0;
    status.word_done  = 1'b0;
    status.blk_done   = 1'b0;
    status.blk_num    = '0;
    status.blk_slot   = '0;
    status.wr_tick    = '0;
    status.time_lost  = 1'b0;
    status.band_lost  = '0;
    tap_valid         = 1'b0;
    tap_words         = '0;
  end

  task automatic stream(input int unsigned words_to_send);
    for (int word = 0; word < words_to_send; word++) begin
      @(posedge clk);
      tap_valid        <= 1'b1;
      tap_words        <= {words1[word], words0[word]};
      status.word_done <= 1'b1;
      status.wr_tick   <= tick_base + TickW'((word + 1) * SamplesPerWord);
      status.blk_done  <= (word % WordsPerBlock) == WordsPerBlock - 1;
      if ((word % WordsPerBlock) == WordsPerBlock - 1) begin
        status.blk_num <= BlockW'((tick_base >> SampleInBlockW) + word / WordsPerBlock);
      end
      @(posedge clk);
      tap_valid        <= 1'b0;
      status.word_done <= 1'b0;
      status.blk_done  <= 1'b0;
    end
    tick_base = tick_base + TickW'(words_to_send * SamplesPerWord);
  endtask

  // Code generator model
  initial begin
    fill.req_ready  = 1'b0;
    fill.data_valid = 1'b0;
    fill.data       = '0;
    fill.data_last  = 1'b0;
    fill.length     = '0;
    fill.err        = 1'b0;
    forever begin
      @(posedge clk);
      if (fill.req_valid && rst_n) begin
        fill.req_ready <= 1'b1;
        @(posedge clk);
        fill.req_ready <= 1'b0;
        repeat (3) @(posedge clk);
        for (int beat = 0; beat < (code_length + 7) / 8; beat++) begin
          fill.data_valid <= 1'b1;
          fill.data       <= fill.chan[0] ? code1_words[beat] : code_words[beat];
          fill.data_last  <= beat == (code_length + 7) / 8 - 1;
          fill.length     <= ChipW'(code_length);
          @(posedge clk);
        end
        fill.data_valid <= 1'b0;
        fill.data_last  <= 1'b0;
      end
    end
  end

  // Sequencer model: takes a handover after a few cycles, or holds it off, and
  // answers with the err and cause that the case names
  logic [RegW-1:0] taken_image[ImageFields];
  logic [ChanW-1:0] taken_chan;
  int unsigned handovers_taken = 0;
  bit hold_ack = 1'b0;
  bit answer_err = 1'b0;
  logic [2:0] answer_cause = '0;

  initial begin
    handover.ack   = 1'b0;
    handover.done  = 1'b0;
    handover.err   = 1'b0;
    handover.cause = '0;
    forever begin
      @(posedge clk);
      if (rst_n && handover.req && !hold_ack) begin
        repeat (3) @(posedge clk);
        handover.ack <= 1'b1;
        @(posedge clk);
        handover.ack <= 1'b0;
        if (rst_n) begin
          taken_chan = handover.chan;
          taken_image[0] = 32'(handover.src_tick);
          taken_image[1] = 32'(handover.chip);
          taken_image[2] = handover.code_frac;
          taken_image[3] = handover.period;
          taken_image[4] = handover.words.car_fw;
          taken_image[5] = handover.words.code_fw;
          handovers_taken++;
          repeat (40) @(posedge clk);
          handover.done  <= 1'b1;
          handover.err   <= answer_err;
          handover.cause <= answer_err ? answer_cause : 3'd0;
          @(posedge clk);
          handover.done  <= 1'b0;
          handover.err   <= 1'b0;
          handover.cause <= '0;
        end
      end
    end
  end

  // DMA model with a random ready delay
  logic [AxiDataW-1:0] got_beat[2];
  int unsigned beats_seen = 0;
  int unsigned records_seen = 0;
  longint unsigned offer_cycle = 0;
  int unsigned ready_wait = 0;
  bit drop_next = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec.unit_ready  <= 1'b0;
      rec.unit_accept <= 1'b0;
      rec.beat_ready  <= 1'b0;
      ready_wait      <= 0;
    end else begin
      rec.beat_ready  <= 1'b1;
      rec.unit_ready  <= 1'b0;
      rec.unit_accept <= 1'b0;
      if (rec.unit_valid && !rec.unit_ready) begin
        if (ready_wait >= 2) begin
          rec.unit_ready  <= 1'b1;
          rec.unit_accept <= !drop_next;
          ready_wait      <= 0;
        end else begin
          ready_wait <= ready_wait + 1;
        end
      end
      if (rec.unit_valid && rec.unit_ready) begin
        drop_next    <= 1'b0;
        offer_cycle  <= cycle;
        records_seen <= records_seen + 1;
        beats_seen   <= 0;
      end
      if (rec.beat_valid && rec.beat_ready) begin
        got_beat[beats_seen] <= rec.beat_data;
        beats_seen           <= beats_seen + 1;
        if (rec.beat_last != (beats_seen == 1)) begin
          $error("beat_last on beat %0d", beats_seen);
          errors++;
        end
      end
    end
  end

  // Register helpers
  task automatic write_reg(input logic [ApbAddrW-1:0] addr, input logic [RegW-1:0] value,
                           input bit expect_err);
    bit err;
    u_master.write(addr, value, err);
    if (err != expect_err) begin
      $error("write 0x%05h = 0x%08h: err %0d, expected %0d", addr, value, err, expect_err);
      errors++;
    end
  endtask

  task automatic read_reg(input logic [ApbAddrW-1:0] addr, output logic [RegW-1:0] value,
                          input bit expect_err);
    bit err;
    u_master.read(addr, value, err);
    if (err != expect_err) begin
      $error("read 0x%05h: err %0d, expected %0d", addr, err, expect_err);
      errors++;
    end
  endtask

  task automatic setup_search();
    write_reg(RegSearchCfg, (mode << 2) | band | (band << 8), 1'b0);
    write_reg(RegBins, bin_count, 1'b0);
    write_reg(RegFirst, first, 1'b0);
    write_reg(RegCount, count, 1'b0);
    write_reg(RegIntegration, integration, 1'b0);
    write_reg(RegTag, tag, 1'b0);
    write_reg(RegCentre, centre, 1'b0);
    write_reg(RegStep, step, 1'b0);
  endtask

  task automatic capture();
    logic [RegW-1:0] value;
    int unsigned captures_before;
    captures_before = seen_captured;
    write_reg(RegCmd, CmdCapture, 1'b0);
    write_reg(RegCmd, CmdCapture, 1'b1);
    stream(word_count);
    repeat (4) @(posedge clk);
    read_reg(RegState, value, 1'b0);
    if (!value[0] || value[1] || seen_captured != captures_before + 1) begin
      $error("capture did not complete: ACQ_STATE 0x%08h", value);
      errors++;
    end
    read_reg(RegTickLo, value, 1'b0);
    if (value != 32'(tick_base - TickW'(word_count * SamplesPerWord) + SamplesPerBlock)) begin
      $error("SNAP_TICK_LO 0x%08h", value);
      errors++;
    end
  endtask

  task automatic search_and_check(input bit hold_target);
    logic [RegW-1:0] value;
    longint unsigned start_cycle;
    int unsigned records_before;
    int unsigned measured;
    records_before = records_seen;
    fork
      write_reg(RegCmd, CmdSearch, 1'b0);
      begin
        @(posedge clk iff (reg_bus.req && reg_bus.addr == RegCmd));
        start_cycle = cycle;
      end
    join
    write_reg(RegCmd, CmdSearch, 1'b1);
    write_reg(RegCmd, CmdCapture, 1'b1);
    wait (records_seen == records_before + 1);
    if (scenario == "drop") begin
      repeat (20) @(posedge clk);
      if (beats_seen != 0) begin
        $error("%0d beats after a dropped record", beats_seen);
        errors++;
      end
      got_beat = expect_beat;
    end else begin
      wait (beats_seen == 2);
    end
    repeat (2) @(posedge clk);
    measured = int'(offer_cycle - start_cycle);
    $display("acq search cycles: %0d, limit %0d%s", measured, SearchLimit,
             hold_target ? "" : " (measured only in this build)");
    if (hold_target && measured > SearchLimit) begin
      $error("search took %0d cycles, over the limit", measured);
      errors++;
    end
    read_reg(RegCycles, value, 1'b0);
    if (value != measured) begin
      $error("CYCLES %0d, testbench measured %0d", value, measured);
      errors++;
    end
    for (int beat = 0; beat < 2; beat++) begin
      if (got_beat[beat] !== expect_beat[beat]) begin
        $error("result beat %0d\n  got      %032h\n  expected %032h", beat, got_beat[beat],
               expect_beat[beat]);
        errors++;
      end
    end
    for (int word = 0; word < 8; word++) begin
      read_reg(RegResult + ApbAddrW'(4 * word), value, 1'b0);
      if (value !== expect_beat[word/4][32*(word%4)+:32]) begin
        $error("RESULT%0d 0x%08h", word, value);
        errors++;
      end
    end
    begin
      int phase;
      int bin;
      int diff;
      phase = int'(got_beat[1][47:32]);
      bin   = int'(signed'(got_beat[1][55:48]));
      diff  = phase - int'(truth_phase);
      if (diff < 0) diff = -diff;
      if (diff > 2046 / 2) diff = 2046 - diff;
      $display("peak 1 at phase %0d bin %0d, signal at phase %0d bin %0d", phase, bin, truth_phase,
               truth_bin);
      if (diff > 2 || bin != truth_bin) begin
        $error("peak 1 is not the signal");
        errors++;
      end
    end
  endtask

  // Band 0 aided from the band 1 result
  task automatic aided_search();
    int file;
    int got;
    int unsigned car_ratio;
    int unsigned code_ratio;
    int unsigned offset;
    int unsigned used_centre;
    int unsigned used_first;
    logic [RegW-1:0] value;
    file = $fopen("acq_aid.txt", "r");
    if (file == 0) begin
      $fatal(1, "acq_aid.txt is missing");
    end
    got = $fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d\n",
        car_ratio,
        code_ratio,
        offset,
        bin_count,
        count,
        tag,
        used_centre,
        used_first,
        truth_phase,
        truth_bin
    );
    got += $fscanf(file, "%h\n", expect_beat[0]);
    got += $fscanf(file, "%h\n", expect_beat[1]);
    $fclose(file);
    if (got != 12) begin
      $fatal(1, "acq_aid.txt has %0d fields, not 12", got);
    end
    write_reg(RegSearchCfg, AidBoth, 1'b0);
    write_reg(RegBins, bin_count, 1'b0);
    write_reg(RegCount, count, 1'b0);
    write_reg(RegTag, tag, 1'b0);
    write_reg(RegFirst, 32'd5, 1'b0);
    write_reg(RegCentre, 32'h1234_5678, 1'b0);
    write_reg(RegAidCar, car_ratio, 1'b0);
    write_reg(RegAidCode, code_ratio, 1'b0);
    write_reg(RegAidOffset, offset, 1'b0);
    search_and_check(1'b1);
    read_reg(RegUsedCentre, value, 1'b0);
    if (value != used_centre) begin
      $error("USED_CENTRE %0d, expected %0d", value, used_centre);
      errors++;
    end
    read_reg(RegUsedFirst, value, 1'b0);
    if (value != used_first) begin
      $error("USED_FIRST %0d, expected %0d", value, used_first);
      errors++;
    end
  endtask

  // Handovers from the result against the reference images, then the refusals
  int unsigned handover_failures = 0;

  task automatic handover_checks();
    int file;
    int got;
    int unsigned cases;
    logic [RegW-1:0] field[8 + ImageFields];
    logic [RegW-1:0] value;
    int unsigned taken_before;
    int unsigned done_before;
    int unsigned failed_before;
    file = $fopen("acq_handover.txt", "r");
    if (file == 0) begin
      $fatal(1, "acq_handover.txt is missing");
    end
    got = $fscanf(file, "%d\n", cases);
    if (got != 1 || cases == 0 || cases > MaxHandovers) begin
      $fatal(1, "acq_handover.txt: bad case count");
    end
    for (int index = 0; index < int'(cases); index++) begin
      got = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8],
          field[9],
          field[10],
          field[11],
          field[12],
          field[13]
      );
      if (got != 8 + ImageFields) begin
        $fatal(1, "acq_handover.txt case %0d has %0d fields", index, got);
      end
      write_reg(RegHoCodeNom, field[2], 1'b0);
      write_reg(RegHoAid, field[3] | (field[4] << 16), 1'b0);
      write_reg(RegHoPeriod, field[5], 1'b0);
      answer_err    = field[6][0];
      answer_cause  = field[7][2:0];
      taken_before  = handovers_taken;
      done_before   = seen_handover;
      failed_before = seen_failed;
      write_reg(RegHandover, field[0] | (field[1] << 8), 1'b0);

      // Refused while the handover is with the sequencer
      write_reg(RegHandover, field[0] | (field[1] << 8), 1'b1);
      write_reg(RegCmd, CmdCapture, 1'b1);
      read_reg(RegState, value, 1'b0);
      if (!value[4]) begin
        $error("handover %0d: ACQ_STATE 0x%08h without bit 4", index, value);
        errors++;
      end
      wait (seen_handover + seen_failed != done_before + failed_before);
      repeat (2) @(posedge clk);
      if (handovers_taken != taken_before + 1 || taken_chan != ChanW'(field[0])) begin
        $error("handover %0d: %0d requests, channel %0d", index, handovers_taken - taken_before,
               taken_chan);
        errors++;
      end
      for (int word = 0; word < int'(ImageFields); word++) begin
        if (taken_image[word] !== field[8+word]) begin
          $error("handover %0d: image field %0d is 0x%08h, expected 0x%08h", index, word,
                 taken_image[word], field[8+word]);
          errors++;
        end
      end
      if (seen_handover != done_before + (field[6][0] ? 0 : 1)
          || seen_failed != failed_before + (field[6][0] ? 1 : 0)) begin
        $error("handover %0d: %0d done and %0d failed pulses", index, seen_handover - done_before,
               seen_failed - failed_before);
        errors++;
      end
      handover_failures += field[6][0];
      read_reg(RegState, value, 1'b0);
      if (value[4] || (field[6][0] && value[14:12] != field[7][2:0])) begin
        $error("handover %0d: ACQ_STATE 0x%08h after the sequencer answered", index, value);
        errors++;
      end
    end
    $fclose(file);

    // Peak 3 and a channel past the last
    write_reg(RegHandover, 32'h0000_0300, 1'b1);
    write_reg(RegHandover, NumChannels, 1'b1);

    // Stale snapshot
    @(posedge clk);
    status.time_lost <= 1'b1;
    @(posedge clk);
    status.time_lost <= 1'b0;
    repeat (3) @(posedge clk);
    write_reg(RegHandover, 32'd0, 1'b1);

    // No result since the last capture, while it runs and after it completes
    write_reg(RegCmd, CmdCapture, 1'b0);
    write_reg(RegHandover, 32'd0, 1'b1);
    stream(word_count);
    repeat (4) @(posedge clk);
    read_reg(RegState, value, 1'b0);
    if (!value[0] || value[5]) begin
      $error("second capture: ACQ_STATE 0x%08h", value);
      errors++;
    end
    write_reg(RegHandover, 32'd0, 1'b1);

    // Same samples, so the same result on snapshot number 2
    expect_beat[1][SnapNumLow+:8] = 8'd2;
    search_and_check(1'b1);

    // A core reset drops a handover that the sequencer has not taken, without a report
    hold_ack      = 1'b1;
    taken_before  = handovers_taken;
    done_before   = seen_handover;
    failed_before = seen_failed;
    write_reg(RegHandover, 32'd9, 1'b0);
    repeat (5) @(posedge clk);
    if (!handover.req) begin
      $error("no handover request before the reset");
      errors++;
    end
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    hold_ack = 1'b0;
    if (handover.req) begin
      $error("handover request survives the reset");
      errors++;
    end
    read_reg(RegState, value, 1'b0);
    if (value != '0) begin
      $error("ACQ_STATE after a reset in mid-handover 0x%08h", value);
      errors++;
    end
    write_reg(RegHandover, 32'd0, 1'b1);
    repeat (100) @(posedge clk);
    if (handovers_taken != taken_before || seen_handover != done_before
        || seen_failed != failed_before) begin
      $error("a handover dropped by reset was taken or reported");
      errors++;
    end
  endtask

  initial begin
    logic [RegW-1:0] value;
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "search";
    end
    load_case();
    repeat (5) @(posedge clk);
    status.time_valid <= 1'b1;
    rst_n <= 1'b1;

    // Access in the first cycle after reset
    read_reg(RegState, value, 1'b0);
    if (value != '0) begin
      $error("ACQ_STATE after reset 0x%08h", value);
      errors++;
    end
    read_reg(RegSearchCfg, value, 1'b0);
    if (value !== '0) begin
      $error("SEARCH_CFG after reset 0x%08h, expected 0", value);
      errors++;
    end
    read_reg(RegCmd, value, 1'b1);
    write_reg(RegCmd, CmdSearch, 1'b1);
    write_reg(RegCmd, CmdSearch | CmdCapture, 1'b1);
    write_reg(RegBins, 32'd20, 1'b1);
    write_reg(RegCount, 32'd0, 1'b1);
    write_reg(RegIntegration, 32'h051, 1'b1);
    write_reg(Base + 20'h3c, 32'd0, 1'b1);
    // A channel number at or above NumChannels answers PSLVERR
    write_reg(RegSearchCfg, (mode << 2) | (NumChannels << 8), 1'b1);
    setup_search();

    if (scenario == "reset") begin
      // Time lost aborts a capture
      write_reg(RegCmd, CmdCapture, 1'b0);
      stream(40);
      @(posedge clk);
      status.time_lost <= 1'b1;
      @(posedge clk);
      status.time_lost <= 1'b0;
      repeat (3) @(posedge clk);
      read_reg(RegState, value, 1'b0);
      if (value[0] || value[1] || seen_aborted != 1) begin
        $error("time lost did not abort the capture: ACQ_STATE 0x%08h", value);
        errors++;
      end
      tick_base = '0;

      // Reset in mid-search, then an access in the first cycle after it
      capture();
      write_reg(RegCmd, CmdSearch, 1'b0);
      repeat (30000) @(posedge clk);
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      read_reg(RegState, value, 1'b0);
      if (value != '0) begin
        $error("ACQ_STATE after a reset in mid-search 0x%08h", value);
        errors++;
      end
      setup_search();
      tick_base = '0;
    end

    capture();
    if (scenario == "handover") begin
      // No result yet on this snapshot
      write_reg(RegHandover, 32'd0, 1'b1);
    end
    if (scenario == "aid") begin
      // Aiding needs a result of the other band on this snapshot
      write_reg(RegSearchCfg, AidBoth, 1'b0);
      write_reg(RegCmd, CmdSearch, 1'b1);
      write_reg(RegSearchCfg, (mode << 2) | band | (band << 8), 1'b0);
    end
    drop_next = scenario == "drop";
    search_and_check(scenario != "reduced");
    if (scenario == "aid") begin
      aided_search();
    end
    if (scenario == "handover") begin
      handover_checks();
    end
    if (seen_done != ((scenario == "aid" || scenario == "handover") ? 2 : 1)) begin
      $error("%0d search done pulses", seen_done);
      errors++;
    end
    if (seen_failed != handover_failures) begin
      $error("%0d failure pulses, %0d expected", seen_failed, handover_failures);
      errors++;
    end

    if (errors == 0 && u_master.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule

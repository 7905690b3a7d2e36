// Gain loop of one band in the core domain
//
// We count the set magnitude bits of every word the ring writer writes and run
// windows of 2^N words. Each window end, configuration hand-over, ring restart
// and time lost becomes one operation that passes the same three stages in
// order (error, integrator add, clamp and apply), so an update under the old
// configuration always lands before the new one takes force. Words come at
// least four cycles apart, which leaves the integrator one update in flight.
module lfg_sample_gain_loop
  import lfg_pkg::*;
  import lfg_sample_gain_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ring writer
    input logic                 word_valid,
    input logic [SignWordW-1:0] mag_bits,
    input logic [    TickW-1:0] word_tick,
    input logic                 restart,
    input logic                 time_lost,

    // Configuration
    input  gain_cfg_t written,
    input  logic      stage_valid,
    input  gain_cfg_t stage_cfg,
    input  logic      lost_apply,
    output logic      stage_waiting,

    // Sample domain seen up
    input logic smp_up,

    // Word towards the sample domain
    output logic             send_valid,
    input  logic             send_ready,
    output logic [GainW-1:0] send_word,
    output logic [TickW-1:0] send_tick,

    // State
    output logic       [       GainW-1:0] gain_word,
    output gain_mode_e                    mode_in_force,
    output logic       [WindowCountW-1:0] last_count,
    output logic       [  WindowSeqW-1:0] windows_done,
    output logic       [       TickW-1:0] apply_tick,
    output logic                          min_set,
    output logic                          max_set
);

  localparam int unsigned SampleInWordW = $clog2(SamplesPerWord);
  localparam int unsigned WordNumW = TickW - SampleInWordW;
  localparam logic [WordInBlockW-1:0] LastWord = WordInBlockW'(WordsPerBlock - 1);
  localparam logic [IntegW-1:0] HalfStep = IntegW'(1) << (GainW - 1);
  localparam int unsigned SideW = 2 + WordNumW;
  localparam int unsigned LostDelay = 3;

  // Count pipeline
  logic                         count_valid;
  logic      [   MagCountW-1:0] word_count;
  logic      [       SideW-1:0] side_in;
  logic      [       SideW-1:0] side_out;
  logic                         restart_p;
  logic                         last_p;
  logic      [    WordNumW-1:0] apply_word_p;
  logic      [   LostDelay-1:0] lost_q;
  logic      [   LostDelay-1:0] lost_apply_q;

  // Windows
  logic                         running_q;
  logic      [WindowCountW-1:0] count_q;
  logic      [  WindowPosW-1:0] pos_q;
  logic      [  WindowPosW-1:0] pos_now;
  logic      [  WindowPosW-1:0] window_last;
  logic      [WindowCountW-1:0] count_now;
  logic                         take_word;
  logic                         window_end;
  logic                         hand_over;
  logic                         stage_q;
  gain_cfg_t                    stage_cfg_q;
  logic      [WindowCountW-1:0] last_count_q;
  logic      [  WindowSeqW-1:0] windows_q;

  // Operation stages
  logic                         op1_valid_q;
  logic                         op1_end_q;
  logic                         op1_over_q;
  logic                         op1_restart_q;
  logic                         op1_lost_q;
  logic      [WindowCountW-1:0] op1_count_q;
  logic      [    WordNumW-1:0] op1_word_q;
  logic                         op2_valid_q;
  logic                         op2_end_q;
  logic                         op2_over_q;
  logic                         op2_restart_q;
  logic                         op2_lost_q;
  logic      [    WordNumW-1:0] op2_word_q;
  logic      [      ErrorW-1:0] op2_error_q;
  logic                         op3_valid_q;
  logic                         op3_end_q;
  logic                         op3_over_q;
  logic                         op3_restart_q;
  logic                         op3_lost_q;
  logic      [    WordNumW-1:0] op3_word_q;
  logic      [     UpdateW-1:0] op3_update_q;

  logic      [WindowCountW-1:0] fraction;
  logic      [        ErrorW:0] error_wide;
  logic      [     UpdateW-1:0] step;
  logic      [     UpdateW-1:0] update;
  logic                         unused_bits;

  // Loop state
  gain_cfg_t                    force_q;
  logic      [      IntegW-1:0] integ_q;
  logic      [       GainW-1:0] word_q;
  logic      [       TickW-1:0] apply_tick_q;
  gain_cfg_t                    force_next;
  logic      [      IntegW-1:0] integ_next;
  logic      [       GainW-1:0] word_next;
  logic      [     UpdateW-1:0] low_limit;
  logic      [     UpdateW-1:0] high_limit;
  logic                         below;
  logic                         above;
  logic                         send;

  logic                         send_valid_q;
  logic      [       GainW-1:0] send_word_q;
  logic      [       TickW-1:0] send_tick_q;

  // Count of the word's magnitudes, with the word number beside it
  assign side_in = {
    restart, word_tick[SampleInWordW+:WordInBlockW] == LastWord, word_tick[TickW-1:SampleInWordW]
  };

  lfg_sample_gain_count #(
      .BitsW(SignWordW),
      .SideW(SideW)
  ) u_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_valid),
      .in_bits  (mag_bits),
      .in_side  (side_in),
      .out_valid(count_valid),
      .out_count(word_count),
      .out_side (side_out)
  );

  assign {restart_p, last_p, apply_word_p} = side_out;

  // Words start on a multiple of 64 ticks, and the error always fits its width
  assign unused_bits = ^{word_tick[SampleInWordW-1:0], error_wide[ErrorW]};

  // Time lost goes with the words, so it lands after the last one before it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_q       <= '0;
      lost_apply_q <= '0;
    end else begin
      lost_q       <= {lost_q[LostDelay-2:0], time_lost};
      lost_apply_q <= {lost_apply_q[LostDelay-2:0], lost_apply};
    end
  end

  // Windows
  assign take_word   = count_valid && (running_q || restart_p);
  assign pos_now     = restart_p ? '0 : pos_q;
  assign count_now   = (restart_p ? '0 : count_q) + WindowCountW'(word_count);
  assign window_last = WindowPosW'((1 << force_q.window) - 1);
  assign window_end  = take_word && pos_now == window_last;
  assign hand_over   = take_word && last_p && stage_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      count_q      <= '0;
      pos_q        <= '0;
      last_count_q <= '0;
      windows_q    <= '0;
    end else if (lost_q[LostDelay-1]) begin
      running_q <= 1'b0;
      count_q   <= '0;
      pos_q     <= '0;
    end else if (take_word) begin
      running_q <= 1'b1;
      if (window_end || hand_over) begin
        count_q <= '0;
        pos_q   <= '0;
      end else begin
        count_q <= count_now;
        pos_q   <= pos_now + 1'b1;
      end
      if (window_end) begin
        last_count_q <= count_now;
        windows_q    <= windows_q + 1'b1;
      end
    end
  end

  // Hand-over of a stamped configuration at the block's last word. The flag
  // is set two cycles after that word's write and one cycle before the word
  // leaves the count, so the word always finds it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= 1'b0;
    end else if (stage_valid) begin
      stage_q <= 1'b1;
    end else if (hand_over) begin
      stage_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      stage_cfg_q <= stage_cfg;
    end
  end

  // Stage 1: fraction error under the configuration in force
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op1_valid_q <= 1'b0;
    end else begin
      op1_valid_q <= take_word || lost_q[LostDelay-1];
    end
  end

  always_ff @(posedge clk) begin
    op1_end_q     <= window_end;
    op1_over_q    <= hand_over;
    op1_restart_q <= take_word && restart_p;
    op1_lost_q    <= lost_q[LostDelay-1] && lost_apply_q[LostDelay-1];
    op1_count_q   <= count_now;
    op1_word_q    <= apply_word_p + WordNumW'(2);
  end

  assign fraction   = op1_count_q << (WindowLogW'(WindowLogMax) - force_q.window);
  assign error_wide = {2'b0, force_q.target} - {1'b0, fraction};

  // Stage 2: integrator plus the shifted error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op2_valid_q <= 1'b0;
    end else begin
      op2_valid_q <= op1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    op2_end_q     <= op1_end_q;
    op2_over_q    <= op1_over_q;
    op2_restart_q <= op1_restart_q;
    op2_lost_q    <= op1_lost_q;
    op2_word_q    <= op1_word_q;
    op2_error_q   <= error_wide[ErrorW-1:0];
  end

  assign step   = UpdateW'($signed(op2_error_q) >>> force_q.shift);
  assign update = {2'b0, integ_q} + step;

  // Stage 3: clamp, mode and hand-over
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op3_valid_q <= 1'b0;
    end else begin
      op3_valid_q <= op2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    op3_end_q     <= op2_end_q;
    op3_over_q    <= op2_over_q;
    op3_restart_q <= op2_restart_q;
    op3_lost_q    <= op2_lost_q;
    op3_word_q    <= op2_word_q;
    op3_update_q  <= update;
  end

  assign low_limit  = {2'b0, force_q.minimum, 8'h00};
  assign high_limit = {2'b0, force_q.maximum, 8'hff};
  assign below      = $signed(op3_update_q) < $signed(low_limit);
  assign above      = $signed(op3_update_q) > $signed(high_limit);

  always_comb begin
    force_next = force_q;
    integ_next = integ_q;
    word_next  = word_q;
    min_set    = 1'b0;
    max_set    = 1'b0;
    if (op3_valid_q) begin
      if (op3_end_q && force_q.mode == MODE_AUTO) begin
        integ_next = below ? low_limit[IntegW-1:0] : above ? high_limit[IntegW-1:0]
            : op3_update_q[IntegW-1:0];
        word_next = integ_next[IntegW-1-:GainW];
        min_set = below;
        max_set = above;
      end else if (op3_end_q && force_q.mode == MODE_MANUAL) begin
        integ_next = {force_q.manual, HalfStep[GainW-1:0]};
        word_next  = force_q.manual;
      end
      if (op3_over_q) begin
        force_next = stage_cfg_q;
      end else if (op3_lost_q) begin
        force_next = written;
      end
      if ((op3_over_q || op3_lost_q) && force_next.mode == MODE_MANUAL) begin
        integ_next = {force_next.manual, HalfStep[GainW-1:0]};
        word_next  = force_next.manual;
      end
    end
  end

  assign send = op3_valid_q && ((op3_end_q && force_q.mode == MODE_AUTO) || op3_over_q
      || op3_restart_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      force_q      <= GainCfgReset;
      integ_q      <= {GainReset, HalfStep[GainW-1:0]};
      word_q       <= GainReset;
      apply_tick_q <= '0;
    end else begin
      force_q <= force_next;
      integ_q <= integ_next;
      word_q  <= word_next;
      if (send) begin
        apply_tick_q <= {op3_word_q, SampleInWordW'(0)};
      end
    end
  end

  // Send register. A later word replaces one still waiting, and a word is
  // dropped while the sample domain is down, because the restart that follows
  // its reset sends the current word again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_valid_q <= 1'b0;
    end else if (!smp_up) begin
      send_valid_q <= 1'b0;
    end else if (send) begin
      send_valid_q <= 1'b1;
    end else if (send_ready) begin
      send_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      send_word_q <= word_next;
      send_tick_q <= {op3_word_q, SampleInWordW'(0)};
    end
  end

  assign stage_waiting = stage_q;
  assign send_valid    = send_valid_q;
  assign send_word     = send_word_q;
  assign send_tick     = send_tick_q;
  assign gain_word     = word_q;
  assign mode_in_force = force_q.mode;
  assign last_count    = last_count_q;
  assign windows_done  = windows_q;
  assign apply_tick    = apply_tick_q;

endmodule

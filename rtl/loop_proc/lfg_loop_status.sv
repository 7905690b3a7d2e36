// Lock indicator, lock flags, slips and the moments C/N0 estimator
//
// The phase-lock indicator is a running mean of the absolute phase error,
// compared with two levels for hysteresis. The C/N0 estimator sums the prompt
// power and its square over a window and, when the window closes, takes a
// table square root and two table logarithms; every table step is followed
// by its own interpolation multiply, split into two partial products and their
// sum. The estimate is ready after twenty-four stages and then waits for the
// filters.
// A bank flip that shrinks the window can close it with up to 128 powers
// summed, so the moments are kept at full width from the window shift on.
module lfg_loop_status
  import lfg_pkg::*;
  import lfg_loop_pkg::*;
  import lfg_loop_tables_pkg::*;
(
    input  logic                   clk,
    input  logic                   complete,
    input  logic        [ErrW-1:0] err_phase,
    input  logic        [    15:0] power,
    input  logic                   side_hit,
    input  logic                   side_enable,
    input  logic        [     2:0] window,
    input  status_cfg_t            cfg,
    input  state_b_t               state,
    output state_b_t               state_next,
    output logic                   lock_lost,
    output logic                   guard_complete,
    output logic                   guard_locked
);

  localparam int unsigned Stages = BackLatency;
  localparam int unsigned Estimate = 23;
  localparam int unsigned GuardStage = Stages - 1 - GuardLead;
  localparam int unsigned LowW = 20;
  localparam int unsigned LogW = 22;
  localparam int unsigned M2W = S2W - 1;
  localparam int unsigned M4W = S4W - 1;
  localparam int unsigned SplitW = 16;
  localparam int unsigned M2HighW = M2W - SplitW;
  localparam int unsigned MomentW = 2 * M2W + 2;
  localparam int unsigned LowWordW = 32;
  localparam int unsigned PowerW = MomentW / 2 + 4;
  localparam logic signed [15:0] DbPerOctave = 16'sd12330;
  localparam logic [SpCountW-1:0] SpFull = '1;

  typedef struct packed {
    logic [6:0] shift_left;
    logic [6:0] shift_right;
    logic [5:0] index;
    logic [9:0] frac;
  } sqrt_norm_t;

  typedef struct packed {
    logic [4:0] octave;
    logic [5:0] index;
    logic [8:0] frac;
  } log_norm_t;

  typedef struct packed {
    logic                       complete;
    logic                       side_hit;
    logic                       side_enable;
    logic [2:0]                 window;
    status_cfg_t                cfg;
    state_b_t                   old;
    state_b_t                   upd;
    logic [15:0]                power;
    logic [16:0]                abs_err;
    logic [31:0]                power_sq;
    logic signed [17:0]         pli_diff;
    logic [LowW:0]              low;
    logic                       window_end;
    logic                       lost;
    logic [M2W-1:0]             m2;
    logic [M4W-1:0]             m4;
    logic [1:0][23:0]           low_part;
    logic [M2W-1:0]             middle;
    logic [2*M2HighW-1:0]       high_sq;
    logic [LowWordW:0]          pair_low;
    logic [1:0][23:0]           sqrt_part;
    logic [6:0]                 signal_length;
    logic [6:0]                 noise_length;
    logic [1:0][22:0]           log_part_signal;
    logic [1:0][22:0]           log_part_noise;
    logic [MomentW-1:0]         square_term;
    logic [MomentW-1:0]         middle_term;
    logic signed [LowWordW+1:0] moment_low;
    logic signed [MomentW-1:0]  moment;
    logic                       moment_pos;
    sqrt_norm_t                 sqrt_norm;
    logic [16:0]                sqrt_base;
    logic signed [17:0]         sqrt_step;
    logic signed [31:0]         sqrt_product;
    logic [17:0]                sqrt_value;
    logic [PowerW-1:0]          signal;
    logic signed [PowerW:0]     noise;
    logic                       noise_pos;
    log_norm_t                  log_signal;
    log_norm_t                  log_noise;
    logic [16:0]                log_base_signal;
    logic [16:0]                log_base_noise;
    logic signed [17:0]         log_step_signal;
    logic signed [17:0]         log_step_noise;
    logic signed [31:0]         log_product_signal;
    logic signed [31:0]         log_product_noise;
    logic [LogW-1:0]            log_signal_value;
    logic [LogW-1:0]            log_noise_value;
    logic signed [15:0]         delta;
    logic signed [31:0]         db_product;
  } stage_t;

  stage_t stage_q[Stages];
  stage_t next[Stages];

  function automatic log_norm_t log_normalize(input logic [PowerW-1:0] value,
                                              input logic [6:0] length);
    logic [14:0] mantissa;
    log_norm_t result;
    // The leading one is implied
    if (length > 7'd16) begin
      mantissa = 15'(value >> (length - 7'd16));
    end else begin
      mantissa = 15'(value << (7'd16 - length));
    end
    result.octave = 5'(length - 7'd1);
    result.index  = mantissa[14:9];
    result.frac   = mantissa[8:0];
    return result;
  endfunction

  always_comb begin
    // Absolute error and power square
    next[0] = '0;
    next[0].complete = complete;
    next[0].side_hit = side_hit;
    next[0].side_enable = side_enable;
    next[0].window = window;
    next[0].cfg = cfg;
    next[0].old = state;
    next[0].upd = state;
    next[0].abs_err = err_phase[ErrW-1] ? 17'(-$signed({err_phase[ErrW-1], err_phase})) :
        17'(err_phase);
    next[0].power = power;
    next[0].power_sq = power * power;

    // Moment sums, indicator difference
    next[1] = stage_q[0];
    next[1].pli_diff = $signed({1'b0, stage_q[0].abs_err}) - $signed({2'b0, stage_q[0].old.pli});
    next[1].upd.s2 = stage_q[0].old.s2 + S2W'(stage_q[0].power);
    next[1].low = stage_q[0].old.s4[LowW-1:0] + stage_q[0].power_sq[LowW-1:0];
    next[1].upd.n = stage_q[0].old.n + 1'b1;

    // Indicator, upper moment sum
    next[2] = stage_q[1];
    next[2].upd.pli = PliW'($signed({2'b0, stage_q[1].old.pli}) +
                            (stage_q[1].pli_diff >>> stage_q[1].cfg.lock_shift));
    next[2].upd.s4 = {
      (S4W - LowW)'(stage_q[1].old.s4[S4W-1:LowW] + (S4W - LowW)'(stage_q[1].power_sq[31:LowW])
          + (S4W - LowW)'(stage_q[1].low[LowW])),
      stage_q[1].low[LowW-1:0]
    };
    next[2].window_end = (stage_q[1].upd.n >= (WinCountW'(1) << stage_q[1].window));
    next[2].m2 = M2W'(stage_q[1].upd.s2 >> stage_q[1].window);

    // Lock flags, slips, side peak, window means
    next[3] = stage_q[2];
    if (stage_q[2].old.plock) begin
      next[3].upd.plock = !(stage_q[2].upd.pli > stage_q[2].cfg.lock_off);
    end else begin
      next[3].upd.plock = (stage_q[2].upd.pli <= stage_q[2].cfg.lock_on);
    end
    next[3].lost = stage_q[2].old.plock && !next[3].upd.plock;
    next[3].upd.slips = stage_q[2].old.slips + SlipW'(next[3].lost);
    if (!stage_q[2].side_enable) begin
      next[3].upd.sp_cnt = '0;
      next[3].upd.side   = 1'b0;
    end else begin
      if (stage_q[2].side_hit) begin
        next[3].upd.sp_cnt = (stage_q[2].old.sp_cnt == SpFull) ? SpFull : stage_q[2].old.sp_cnt + 1'b1;
      end else begin
        next[3].upd.sp_cnt = (stage_q[2].old.sp_cnt == '0) ? '0 : stage_q[2].old.sp_cnt - 1'b1;
      end
      if (next[3].upd.sp_cnt == SpFull) begin
        next[3].upd.side = 1'b1;
      end else if (next[3].upd.sp_cnt == '0) begin
        next[3].upd.side = 1'b0;
      end
    end
    next[3].m4 = M4W'(stage_q[2].upd.s4 >> stage_q[2].window);

    // Twice the second moment squared, as two terms from three partial
    // products, the square of the low half from two byte products
    begin
      logic [ SplitW-1:0] low;
      logic [M2HighW-1:0] high;
      low = stage_q[2].m2[SplitW-1:0];
      high = stage_q[2].m2[M2W-1:SplitW];
      next[3].low_part[0] = 24'(low * low[7:0]);
      next[3].low_part[1] = 24'(low * low[15:8]);
      next[3].middle = high * low;
      next[3].high_sq = high * high;
    end

    next[4] = stage_q[3];
    begin
      logic [2*SplitW-1:0] low_sq;
      low_sq = 32'(stage_q[3].low_part[0]) + {stage_q[3].low_part[1], 8'd0};
      next[4].square_term = MomentW'({stage_q[3].high_sq, low_sq, 1'b0});
      next[4].middle_term = MomentW'(stage_q[3].middle) << (SplitW + 2);
    end

    // Signal moment, low word with its carry, then the high part
    next[5] = stage_q[4];
    next[5].pair_low = (LowWordW + 1)'(stage_q[4].square_term[LowWordW-1:0]) +
        (LowWordW + 1)'(stage_q[4].middle_term[LowWordW-1:0]);

    next[6] = stage_q[5];
    next[6].moment_low = $signed({1'b0, stage_q[5].pair_low}) -
        $signed({2'b0, stage_q[5].m4[LowWordW-1:0]});

    next[7] = stage_q[6];
    begin
      logic [MomentW-LowWordW-1:0] upper;
      upper = stage_q[6].square_term[MomentW-1:LowWordW] +
          stage_q[6].middle_term[MomentW-1:LowWordW] -
          (MomentW - LowWordW)'(stage_q[6].m4[M4W-1:LowWordW]) +
          (MomentW - LowWordW)'($signed(stage_q[6].moment_low[LowWordW+1:LowWordW]));
      next[7].moment = {upper, stage_q[6].moment_low[LowWordW-1:0]};
    end

    // Square root normalization
    next[8] = stage_q[7];
    next[8].moment_pos = (stage_q[7].moment > 0);
    begin
      logic [ 6:0] length;
      logic [ 6:0] even;
      logic [15:0] mantissa;
      length = bit_length(64'(stage_q[7].moment[MomentW-2:0]));
      // Pairs of bits keep the square root exact in the exponent
      if (length >= 7'd16) begin
        even = (length - 7'd15) & 7'h7e;
        mantissa = 16'(stage_q[7].moment[MomentW-2:0] >> even);
        next[8].sqrt_norm.shift_left = '0;
        next[8].sqrt_norm.shift_right = even;
      end else begin
        even = (7'd16 - length) & 7'h7e;
        mantissa = 16'(stage_q[7].moment[MomentW-2:0] << even);
        next[8].sqrt_norm.shift_left = even;
        next[8].sqrt_norm.shift_right = '0;
      end
      next[8].sqrt_norm.index = mantissa[15:10];
      next[8].sqrt_norm.frac  = mantissa[9:0];
    end

    // Square root table
    next[9] = stage_q[8];
    next[9].sqrt_base = sqrt_point({1'b0, stage_q[8].sqrt_norm.index});
    next[9].sqrt_step = $signed({1'b0, sqrt_point(7'(stage_q[8].sqrt_norm.index) + 7'd1)}) -
        $signed({1'b0, sqrt_point({1'b0, stage_q[8].sqrt_norm.index})});

    next[10] = stage_q[9];
    next[10].sqrt_part[0] =
        24'(stage_q[9].sqrt_step * $signed({1'b0, stage_q[9].sqrt_norm.frac[4:0]}));
    next[10].sqrt_part[1] =
        24'(stage_q[9].sqrt_step * $signed({1'b0, stage_q[9].sqrt_norm.frac[9:5]}));

    next[11] = stage_q[10];
    next[11].sqrt_product = 32'($signed(stage_q[10].sqrt_part[0])) +
        (32'($signed(stage_q[10].sqrt_part[1])) <<< 5);

    next[12] = stage_q[11];
    next[12].sqrt_value = 18'(stage_q[11].sqrt_base) + 18'(stage_q[11].sqrt_product >>> 10);

    // Scale to 16 sqrt(X)
    next[13] = stage_q[12];
    begin
      logic signed [7:0] exponent;
      exponent = $signed({1'b0, stage_q[12].sqrt_norm.shift_right[6:1]}) -
          $signed({1'b0, stage_q[12].sqrt_norm.shift_left[6:1]}) - 8'sd4;
      if (exponent >= 0) begin
        next[13].signal = PowerW'(stage_q[12].sqrt_value << exponent);
      end else begin
        next[13].signal = PowerW'(stage_q[12].sqrt_value >> (-exponent));
      end
    end

    // Noise moment
    next[14] = stage_q[13];
    next[14].noise = $signed({1'b0, PowerW'({stage_q[13].m2, 4'b0})}) -
        $signed({1'b0, stage_q[13].signal});
    next[14].noise_pos = 1'b0;

    // Logarithms
    next[15] = stage_q[14];
    next[15].noise_pos = (stage_q[14].noise > 0);
    next[15].signal_length = bit_length(64'(stage_q[14].signal));
    next[15].noise_length = bit_length(64'(stage_q[14].noise[PowerW-1:0]));

    next[16] = stage_q[15];
    next[16].log_signal = log_normalize(stage_q[15].signal, stage_q[15].signal_length);
    next[16].log_noise = log_normalize(stage_q[15].noise[PowerW-1:0], stage_q[15].noise_length);

    next[17] = stage_q[16];
    next[17].log_base_signal = log_point({1'b0, stage_q[16].log_signal.index});
    next[17].log_step_signal = $signed({1'b0, log_point(7'(stage_q[16].log_signal.index) + 7'd1)}) -
        $signed({1'b0, log_point({1'b0, stage_q[16].log_signal.index})});
    next[17].log_base_noise = log_point({1'b0, stage_q[16].log_noise.index});
    next[17].log_step_noise = $signed({1'b0, log_point(7'(stage_q[16].log_noise.index) + 7'd1)}) -
        $signed({1'b0, log_point({1'b0, stage_q[16].log_noise.index})});

    next[18] = stage_q[17];
    next[18].log_part_signal[0] =
        23'(stage_q[17].log_step_signal * $signed({1'b0, stage_q[17].log_signal.frac[4:0]}));
    next[18].log_part_signal[1] =
        23'(stage_q[17].log_step_signal * $signed({1'b0, stage_q[17].log_signal.frac[8:5]}));
    next[18].log_part_noise[0] =
        23'(stage_q[17].log_step_noise * $signed({1'b0, stage_q[17].log_noise.frac[4:0]}));
    next[18].log_part_noise[1] =
        23'(stage_q[17].log_step_noise * $signed({1'b0, stage_q[17].log_noise.frac[8:5]}));

    next[19] = stage_q[18];
    next[19].log_product_signal = 32'($signed(stage_q[18].log_part_signal[0])) +
        (32'($signed(stage_q[18].log_part_signal[1])) <<< 5);
    next[19].log_product_noise = 32'($signed(stage_q[18].log_part_noise[0])) +
        (32'($signed(stage_q[18].log_part_noise[1])) <<< 5);

    next[20] = stage_q[19];
    next[20].log_signal_value = {1'b0, stage_q[19].log_signal.octave, 16'd0}
        + LogW'(stage_q[19].log_base_signal) + LogW'(stage_q[19].log_product_signal >>> 9);
    next[20].log_noise_value = {1'b0, stage_q[19].log_noise.octave, 16'd0}
        + LogW'(stage_q[19].log_base_noise) + LogW'(stage_q[19].log_product_noise >>> 9);

    next[21] = stage_q[20];
    next[21].delta = 16'(($signed({1'b0, stage_q[20].log_signal_value}) -
                          $signed({1'b0, stage_q[20].log_noise_value})) >>> 8);

    next[22] = stage_q[21];
    next[22].db_product = stage_q[21].delta * DbPerOctave;

    // Estimate, signal-present flag, window restart
    next[23] = stage_q[22];
    begin
      logic signed [31:0] estimate;
      logic [Cn0W-1:0]    cn0;
      estimate = (stage_q[22].db_product >>> 12) + 32'($signed(stage_q[22].cfg.cn0_offset));
      if (!stage_q[22].moment_pos) begin
        cn0 = '0;
      end else if (!stage_q[22].noise_pos) begin
        cn0 = '1;
      end else if (estimate < 0) begin
        cn0 = '0;
      end else if (estimate > 32'sd65535) begin
        cn0 = '1;
      end else begin
        cn0 = estimate[Cn0W-1:0];
      end
      if (stage_q[22].window_end) begin
        next[23].upd.cn0 = cn0;
        if (stage_q[22].old.present) begin
          next[23].upd.present = !(cn0 < stage_q[22].cfg.cn0_off);
        end else begin
          next[23].upd.present = (cn0 >= stage_q[22].cfg.cn0_on);
        end
        next[23].upd.s2 = '0;
        next[23].upd.s4 = '0;
        next[23].upd.n  = '0;
      end
    end

    // The code word conversion of the filters takes longer
    for (int k = Estimate + 1; k < Stages; k++) begin
      next[k] = stage_q[k-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Stages; s++) begin
      stage_q[s] <= next[s];
    end
  end

  assign state_next = stage_q[Stages-1].complete ? stage_q[Stages-1].upd : stage_q[Stages-1].old;
  assign lock_lost = stage_q[Stages-1].complete && stage_q[Stages-1].lost;

  // Phase lock for the guard watch, settled since the lock flags stage
  assign guard_complete = stage_q[GuardStage].complete;
  assign guard_locked = stage_q[GuardStage].upd.plock;

endmodule

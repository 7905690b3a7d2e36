// Lock indicator, lock flags, slips and the moments C/N0 estimator
//
// The phase-lock indicator is a running mean of the absolute phase error,
// compared with two levels for hysteresis. The C/N0 estimator sums the prompt
// power and its square over a window, forms the signal and the variance of
// the power exactly from the sums, and converts them with a table square
// root and three table logarithms, ready after twenty-six stages.
module lfg_loop_status
  import lfg_pkg::*;
  import lfg_loop_pkg::*;
  import lfg_loop_tables_pkg::*;
(
    input  logic                       clk,
    input  logic                       complete,
    input  logic                       dump,
    input  logic                       boundary,
    input  logic                       two_bit,
    input  logic        [LenCodeW-1:0] len_code,
    input  logic        [    ErrW-1:0] err_phase,
    input  logic        [        15:0] power,
    input  logic                       side_hit,
    input  logic                       side_enable,
    input  logic        [         2:0] window,
    input  status_cfg_t                cfg,
    input  status_t                    state,
    output status_t                    state_next,
    output logic                       lock_lost,
    output logic                       guard_complete,
    output logic                       guard_locked
);

  localparam int unsigned Stages = BackLatency;
  localparam int unsigned Estimate = 25;
  localparam int unsigned GuardStage = Stages - 1 - GuardLead;
  localparam int unsigned LowW = 20;
  localparam int unsigned LogW = 23;
  localparam int unsigned SplitW = 16;
  localparam int unsigned HighW = S2W - SplitW;
  localparam int unsigned SquareW = 2 * S2W;
  localparam int unsigned FourthW = S4W + 7;
  localparam int unsigned MomentW = SquareW + 2;
  localparam int unsigned VarianceW = MomentW - 1;
  localparam int unsigned LowWordW = 32;
  localparam int unsigned HighWordW = MomentW - LowWordW;
  localparam int unsigned PowerW = MomentW / 2 + 4;
  localparam int unsigned TotalW = PowerW + 1;
  localparam logic signed [15:0] DbPerOctave = 16'sd12330;
  localparam logic [SpCountW-1:0] SpFull = '1;

  typedef struct packed {
    logic [6:0] shift_left;
    logic [6:0] shift_right;
    logic [5:0] index;
    logic [9:0] frac;
  } sqrt_norm_t;

  typedef struct packed {
    logic [5:0] octave;
    logic [5:0] index;
    logic [8:0] frac;
  } log_norm_t;

  typedef struct packed {
    logic [15:0] offset;
    logic [15:0] on;
    logic [15:0] off;
  } cn0_cfg_t;

  // Every stage holds the status as it will be written, already chosen
  // between old and new by the complete flag, so no stage keeps both
  typedef struct packed {
    logic    complete;
    logic    cn0_step;
    logic    lost;
    status_t stat;
  } track_t;

  function automatic log_norm_t log_normalize(input logic [63:0] value, input logic [6:0] length,
                                              input logic [6:0] extra);
    logic [14:0] mantissa;
    log_norm_t result;
    // The leading one is implied
    if (length > 7'd16) begin
      mantissa = 15'(value >> (length - 7'd16));
    end else begin
      mantissa = 15'(value << (7'd16 - length));
    end
    result.octave = 6'(length - 7'd1 + extra);
    result.index  = mantissa[14:9];
    result.frac   = mantissa[8:0];
    return result;
  endfunction

  track_t                   track_q         [Stages];

  // Fields read far down the pipeline
  cn0_cfg_t                 cn0_cfg_late;
  logic                     window_end_late;
  logic                     moment_pos_late;
  logic                     noise_pos_late;
  logic     [      S2W-1:0] sum2_late;
  logic     [VarianceW-1:0] variance_late;

  // Stage 0: absolute error and power square
  typedef struct packed {
    logic        side_hit;
    logic        side_enable;
    logic [2:0]  window;
    logic [2:0]  lock_shift;
    logic [15:0] lock_on;
    logic [15:0] lock_off;
    logic [15:0] power;
    logic [16:0] abs_err;
    logic [31:0] power_sq;
  } stage0_t;

  stage0_t s0_q;

  // A change of integration length empties the C/N0 window at once, because
  // N changes only on a boundary. A width switch empties it too, and the
  // window restarts after the next boundary. Either way the window never
  // mixes two scales.
  track_t  entry;

  always_comb begin
    entry = '{complete: complete, cn0_step: 1'b0, lost: 1'b0, stat: state};
    if (dump && (len_code != state.ilen)) begin
      entry.stat.s2 = '0;
      entry.stat.s4 = '0;
      entry.stat.n  = '0;
    end
    if (dump) begin
      entry.stat.ilen = len_code;
    end

    if (dump && (two_bit != state.wid)) begin
      entry.stat.s2 = '0;
      entry.stat.s4 = '0;
      entry.stat.n = '0;
      entry.stat.cn0_wait = 1'b1;
    end
    if (dump) begin
      entry.stat.wid = two_bit;
    end
    entry.cn0_step = complete && !entry.stat.cn0_wait;
    if (boundary) begin
      entry.stat.cn0_wait = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    track_q[0] <= entry;
    s0_q.side_hit <= side_hit;
    s0_q.side_enable <= side_enable;
    s0_q.window <= window;
    s0_q.lock_shift <= cfg.lock_shift;
    s0_q.lock_on <= cfg.lock_on;
    s0_q.lock_off <= cfg.lock_off;
    s0_q.power <= power;
    s0_q.abs_err <= err_phase[ErrW-1] ? 17'(-$signed(
        {err_phase[ErrW-1], err_phase}
    )) : 17'(err_phase);
    s0_q.power_sq <= power * power;
  end

  lfg_loop_delay #(
      .WIDTH($bits(cn0_cfg_t)),
      .DEPTH(Estimate)
  ) u_cn0_cfg_delay (
      .clk(clk),
      .d  ({cfg.cn0_offset, cfg.cn0_on, cfg.cn0_off}),
      .q  (cn0_cfg_late)
  );

  // Stage 1: moment sums, indicator difference
  typedef struct packed {
    logic            side_hit;
    logic            side_enable;
    logic [2:0]      window;
    logic [15:0]     lock_on;
    logic [15:0]     lock_off;
    logic [31:LowW]  power_sq_high;
    logic [LowW:0]   low;
    logic [PliW-1:0] pli_step;
  } stage1_t;

  stage1_t s1_q;

  always_ff @(posedge clk) begin
    logic signed [17:0] pli_diff;
    track_q[1] <= track_q[0];
    if (track_q[0].cn0_step) begin
      track_q[1].stat.s2 <= track_q[0].stat.s2 + S2W'(s0_q.power);
      track_q[1].stat.n  <= track_q[0].stat.n + 1'b1;
    end
    s1_q.side_hit <= s0_q.side_hit;
    s1_q.side_enable <= s0_q.side_enable;
    s1_q.window <= s0_q.window;
    s1_q.lock_on <= s0_q.lock_on;
    s1_q.lock_off <= s0_q.lock_off;
    s1_q.power_sq_high <= s0_q.power_sq[31:LowW];
    s1_q.low <= track_q[0].stat.s4[LowW-1:0] + s0_q.power_sq[LowW-1:0];
    // The indicator step is formed here and added in the next stage
    pli_diff = $signed({1'b0, s0_q.abs_err}) - $signed({2'b0, track_q[0].stat.pli});
    s1_q.pli_step <= PliW'(pli_diff >>> s0_q.lock_shift);
  end

  // Stage 2: indicator, upper moment sum, window sum. A bank flip that
  // shrinks the window can close it with up to 128 powers summed, so the
  // moments are kept at full width from here on.
  typedef struct packed {
    logic           side_hit;
    logic           side_enable;
    logic [2:0]     window;
    logic [15:0]    lock_on;
    logic [15:0]    lock_off;
    logic [S2W-1:0] sum2;
  } stage2_t;

  stage2_t s2_q;
  logic    window_end_q;

  always_ff @(posedge clk) begin
    track_q[2] <= track_q[1];
    if (track_q[1].complete) begin
      track_q[2].stat.pli <= track_q[1].stat.pli + s1_q.pli_step;
    end
    if (track_q[1].cn0_step) begin
      track_q[2].stat.s4 <= {
        (S4W - LowW)'(track_q[1].stat.s4[S4W-1:LowW] + (S4W - LowW)'(s1_q.power_sq_high)
            + (S4W - LowW)'(s1_q.low[LowW])),
        s1_q.low[LowW-1:0]
      };
    end
    s2_q.side_hit <= s1_q.side_hit;
    s2_q.side_enable <= s1_q.side_enable;
    s2_q.window <= s1_q.window;
    s2_q.lock_on <= s1_q.lock_on;
    s2_q.lock_off <= s1_q.lock_off;
    s2_q.sum2 <= track_q[1].stat.s2;
    window_end_q <= (track_q[1].stat.n >= (WinCountW'(1) << s1_q.window));
  end

  lfg_loop_delay #(
      .WIDTH(1),
      .DEPTH(Estimate - 3)
  ) u_window_end_delay (
      .clk(clk),
      .d  (window_end_q),
      .q  (window_end_late)
  );

  lfg_loop_delay #(
      .WIDTH(S2W),
      .DEPTH(12)
  ) u_sum2_delay (
      .clk(clk),
      .d  (s2_q.sum2),
      .q  (sum2_late)
  );

  // Stage 3: lock flags, slips, side peak, scaled fourth moment, the square
  // of the power sum as three partial products, the low half from two byte
  // products
  typedef struct packed {
    logic [FourthW-1:0] fourth;
    logic [1:0][23:0]   low_part;
    logic [S2W-1:0]     middle;
    logic [2*HighW-1:0] high_sq;
  } stage3_t;

  stage3_t s3_q;

  always_ff @(posedge clk) begin
    logic                plock;
    logic [SpCountW-1:0] sp_cnt;
    logic                side;
    logic [  SplitW-1:0] low;
    logic [   HighW-1:0] high;

    if (track_q[2].stat.plock) begin
      plock = !(track_q[2].stat.pli > s2_q.lock_off);
    end else begin
      plock = (track_q[2].stat.pli <= s2_q.lock_on);
    end
    side = track_q[2].stat.side;
    if (!s2_q.side_enable) begin
      sp_cnt = '0;
      side   = 1'b0;
    end else begin
      if (s2_q.side_hit) begin
        sp_cnt = (track_q[2].stat.sp_cnt == SpFull) ? SpFull : track_q[2].stat.sp_cnt + 1'b1;
      end else begin
        sp_cnt = (track_q[2].stat.sp_cnt == '0) ? '0 : track_q[2].stat.sp_cnt - 1'b1;
      end
      if (sp_cnt == SpFull) begin
        side = 1'b1;
      end else if (sp_cnt == '0) begin
        side = 1'b0;
      end
    end

    track_q[3] <= track_q[2];
    if (track_q[2].complete) begin
      track_q[3].lost <= track_q[2].stat.plock && !plock;
      track_q[3].stat.plock <= plock;
      track_q[3].stat.slips <= track_q[2].stat.slips + SlipW'(track_q[2].stat.plock && !plock);
      track_q[3].stat.sp_cnt <= sp_cnt;
      track_q[3].stat.side <= side;
    end

    s3_q.fourth <= FourthW'(track_q[2].stat.s4) << s2_q.window;
    low  = s2_q.sum2[SplitW-1:0];
    high = s2_q.sum2[S2W-1:SplitW];
    s3_q.low_part[0] <= 24'(low * low[7:0]);
    s3_q.low_part[1] <= 24'(low * low[15:8]);
    s3_q.middle <= high * low;
    s3_q.high_sq <= high * high;
  end

  // Stage 4: square of the power sum as two terms
  typedef struct packed {
    logic [FourthW-1:0] fourth;
    logic [SquareW-1:0] square_term;
    logic [SquareW-1:0] middle_term;
  } stage4_t;

  stage4_t s4_q;

  always_ff @(posedge clk) begin
    logic [2*SplitW-1:0] low_sq;
    track_q[4] <= track_q[3];
    low_sq = 32'(s3_q.low_part[0]) + {s3_q.low_part[1], 8'd0};
    s4_q.fourth <= s3_q.fourth;
    s4_q.square_term <= {s3_q.high_sq, low_sq};
    s4_q.middle_term <= SquareW'(s3_q.middle) << (SplitW + 1);
  end

  // Stages 5 and 6: square of the power sum, low word with its carry, then
  // the high word
  typedef struct packed {
    logic [FourthW-1:0]        fourth;
    logic [SquareW-1:LowWordW] square_high;
    logic [SquareW-1:LowWordW] middle_high;
    logic [LowWordW:0]         pair_low;
  } stage5_t;

  typedef struct packed {
    logic [FourthW-1:0] fourth;
    logic [SquareW-1:0] square;
  } stage6_t;

  stage5_t s5_q;
  stage6_t s6_q;

  always_ff @(posedge clk) begin
    track_q[5] <= track_q[4];
    s5_q.fourth <= s4_q.fourth;
    s5_q.square_high <= s4_q.square_term[SquareW-1:LowWordW];
    s5_q.middle_high <= s4_q.middle_term[SquareW-1:LowWordW];
    s5_q.pair_low <= (LowWordW + 1)'(s4_q.square_term[LowWordW-1:0]) +
        (LowWordW + 1)'(s4_q.middle_term[LowWordW-1:0]);

    track_q[6] <= track_q[5];
    s6_q.fourth <= s5_q.fourth;
    s6_q.square <= {
      s5_q.square_high + s5_q.middle_high + (SquareW - LowWordW)'(s5_q.pair_low[LowWordW]),
      s5_q.pair_low[LowWordW-1:0]
    };
  end

  // Stages 7 and 8: X = 2 Q - M and V = M - Q, low words with their borrows,
  // then the high words
  typedef struct packed {
    logic [MomentW-1:LowWordW] twice_high;
    logic [MomentW-1:LowWordW] square_high;
    logic [MomentW-1:LowWordW] fourth_high;
    logic signed [LowWordW:0]  signal_low;
    logic signed [LowWordW:0]  variance_low;
  } stage7_t;

  stage7_t s7_q;
  logic signed [MomentW-1:0] moment_q;
  logic signed [MomentW-1:0] variance_q;

  always_ff @(posedge clk) begin
    logic [MomentW-1:0] twice;
    logic [MomentW-1:0] square;
    logic [MomentW-1:0] fourth;
    twice  = MomentW'(s6_q.square) << 1;
    square = MomentW'(s6_q.square);
    fourth = MomentW'(s6_q.fourth);

    track_q[7] <= track_q[6];
    s7_q.twice_high <= twice[MomentW-1:LowWordW];
    s7_q.square_high <= square[MomentW-1:LowWordW];
    s7_q.fourth_high <= fourth[MomentW-1:LowWordW];
    s7_q.signal_low <= $signed({1'b0, twice[LowWordW-1:0]}) - $signed({1'b0, fourth[LowWordW-1:0]});
    s7_q.variance_low <= $signed(
        {1'b0, fourth[LowWordW-1:0]}
    ) - $signed(
        {1'b0, square[LowWordW-1:0]}
    );

    track_q[8] <= track_q[7];
    moment_q <= {
      s7_q.twice_high - s7_q.fourth_high - HighWordW'(s7_q.signal_low[LowWordW]),
      s7_q.signal_low[LowWordW-1:0]
    };
    variance_q <= {
      s7_q.fourth_high - s7_q.square_high - HighWordW'(s7_q.variance_low[LowWordW]),
      s7_q.variance_low[LowWordW-1:0]
    };
  end

  // Stage 9: square root normalization
  logic [1:0] moment_sign_q;
  sqrt_norm_t sqrt_norm_q;

  always_ff @(posedge clk) begin
    logic [ 6:0] length;
    logic [ 6:0] even;
    logic [15:0] mantissa;
    track_q[9] <= track_q[8];
    moment_sign_q <= {moment_q > 0, variance_q > 0};
    length = bit_length(64'(moment_q[MomentW-2:0]));
    // Pairs of bits keep the square root exact in the exponent
    if (length >= 7'd16) begin
      even = (length - 7'd15) & 7'h7e;
      mantissa = 16'(moment_q[MomentW-2:0] >> even);
      sqrt_norm_q.shift_left  <= '0;
      sqrt_norm_q.shift_right <= even;
    end else begin
      even = (7'd16 - length) & 7'h7e;
      mantissa = 16'(moment_q[MomentW-2:0] << even);
      sqrt_norm_q.shift_left  <= even;
      sqrt_norm_q.shift_right <= '0;
    end
    sqrt_norm_q.index <= mantissa[15:10];
    sqrt_norm_q.frac  <= mantissa[9:0];
  end

  lfg_loop_delay #(
      .WIDTH(2),
      .DEPTH(Estimate - 10)
  ) u_moment_sign_delay (
      .clk(clk),
      .d  (moment_sign_q),
      .q  ({moment_pos_late, noise_pos_late})
  );

  lfg_loop_delay #(
      .WIDTH(VarianceW),
      .DEPTH(7)
  ) u_variance_delay (
      .clk(clk),
      .d  (VarianceW'(variance_q)),
      .q  (variance_late)
  );

  // Stage 10: square root table
  typedef struct packed {
    logic [6:1]         shift_left;
    logic [6:1]         shift_right;
    logic [9:0]         frac;
    logic [16:0]        base;
    logic signed [17:0] step;
  } stage10_t;

  stage10_t s10_q;

  always_ff @(posedge clk) begin
    track_q[10] <= track_q[9];
    s10_q.shift_left <= sqrt_norm_q.shift_left[6:1];
    s10_q.shift_right <= sqrt_norm_q.shift_right[6:1];
    s10_q.frac <= sqrt_norm_q.frac;
    s10_q.base <= sqrt_point({1'b0, sqrt_norm_q.index});
    s10_q.step <= $signed(
        {1'b0, sqrt_point(7'(sqrt_norm_q.index) + 7'd1)}
    ) - $signed(
        {1'b0, sqrt_point({1'b0, sqrt_norm_q.index})}
    );
  end

  // Stages 11 to 13: interpolation, partial products, their sum, the value
  typedef struct packed {
    logic [6:1]       shift_left;
    logic [6:1]       shift_right;
    logic [16:0]      base;
    logic [1:0][23:0] part;
  } stage11_t;

  typedef struct packed {
    logic [6:1]         shift_left;
    logic [6:1]         shift_right;
    logic [16:0]        base;
    logic signed [31:0] interpolated;
  } stage12_t;

  typedef struct packed {
    logic [6:1]  shift_left;
    logic [6:1]  shift_right;
    logic [17:0] value;
  } stage13_t;

  stage11_t s11_q;
  stage12_t s12_q;
  stage13_t s13_q;

  always_ff @(posedge clk) begin
    track_q[11] <= track_q[10];
    s11_q.shift_left <= s10_q.shift_left;
    s11_q.shift_right <= s10_q.shift_right;
    s11_q.base <= s10_q.base;
    s11_q.part[0] <= 24'(s10_q.step * $signed({1'b0, s10_q.frac[4:0]}));
    s11_q.part[1] <= 24'(s10_q.step * $signed({1'b0, s10_q.frac[9:5]}));

    track_q[12] <= track_q[11];
    s12_q.shift_left <= s11_q.shift_left;
    s12_q.shift_right <= s11_q.shift_right;
    s12_q.base <= s11_q.base;
    s12_q.interpolated <= 32'($signed(s11_q.part[0])) + (32'($signed(s11_q.part[1])) <<< 5);

    track_q[13] <= track_q[12];
    s13_q.shift_left <= s12_q.shift_left;
    s13_q.shift_right <= s12_q.shift_right;
    s13_q.value <= 18'(s12_q.base) + 18'(s12_q.interpolated >>> 10);
  end

  // Stage 14: scale to 16 sqrt(X)
  logic [PowerW-1:0] signal_q;

  always_ff @(posedge clk) begin
    logic signed [7:0] exponent;
    track_q[14] <= track_q[13];
    exponent = $signed({1'b0, s13_q.shift_right}) - $signed({1'b0, s13_q.shift_left}) - 8'sd4;
    if (exponent >= 0) begin
      signal_q <= PowerW'(s13_q.value << exponent);
    end else begin
      signal_q <= PowerW'(s13_q.value >> (-exponent));
    end
  end

  // Stage 15: signal plus total power, 16 s2 + Pd
  typedef struct packed {
    logic [PowerW-1:0] signal;
    logic [TotalW-1:0] total;
  } stage15_t;

  stage15_t s15_q;

  always_ff @(posedge clk) begin
    track_q[15]  <= track_q[14];
    s15_q.signal <= signal_q;
    s15_q.total  <= TotalW'({sum2_late, 4'b0}) + TotalW'(signal_q);
  end

  // Stage 16: logarithm lengths
  typedef struct packed {
    logic [PowerW-1:0]    signal;
    logic [TotalW-1:0]    total;
    logic [VarianceW-1:0] variance;
    logic [6:0]           signal_length;
    logic [6:0]           total_length;
    logic [6:0]           variance_length;
  } stage16_t;

  stage16_t s16_q;

  always_ff @(posedge clk) begin
    track_q[16] <= track_q[15];
    s16_q.signal <= s15_q.signal;
    s16_q.total <= s15_q.total;
    s16_q.variance <= variance_late;
    s16_q.signal_length <= bit_length(64'(s15_q.signal));
    s16_q.total_length <= bit_length(64'(s15_q.total));
    s16_q.variance_length <= bit_length(64'(variance_late));
  end

  // Stage 17: logarithm normalization. The variance lane takes 2^19 off the
  // sum as eight more octaves, because the noise is 256 V / (16 s2 + Pd).
  typedef struct packed {
    log_norm_t signal;
    log_norm_t total;
    log_norm_t variance;
  } log_triple_t;

  log_triple_t s17_q;

  always_ff @(posedge clk) begin
    track_q[17] <= track_q[16];
    s17_q.signal <= log_normalize(64'(s16_q.signal), s16_q.signal_length, 7'd0);
    s17_q.total <= log_normalize(64'(s16_q.total), s16_q.total_length, 7'd0);
    s17_q.variance <= log_normalize(64'(s16_q.variance), s16_q.variance_length, 7'd8);
  end

  // Stages 18 to 21: logarithm tables, partial products, their sums, values
  typedef struct packed {
    logic [5:0]         octave;
    logic [8:0]         frac;
    logic [16:0]        base;
    logic signed [17:0] step;
  } log_table_t;

  typedef struct packed {
    logic [5:0]       octave;
    logic [16:0]      base;
    logic [1:0][22:0] part;
  } log_part_t;

  typedef struct packed {
    logic [5:0]         octave;
    logic [16:0]        base;
    logic signed [31:0] interpolated;
  } log_product_t;

  function automatic log_table_t log_table(input log_norm_t value);
    log_table_t result;
    result.octave = value.octave;
    result.frac = value.frac;
    result.base = log_point({1'b0, value.index});
    result.step = $signed({1'b0, log_point(7'(value.index) + 7'd1)}) -
        $signed({1'b0, log_point({1'b0, value.index})});
    return result;
  endfunction

  function automatic log_part_t log_parts(input log_table_t value);
    log_part_t result;
    result.octave = value.octave;
    result.base = value.base;
    result.part[0] = 23'(value.step * $signed({1'b0, value.frac[4:0]}));
    result.part[1] = 23'(value.step * $signed({1'b0, value.frac[8:5]}));
    return result;
  endfunction

  function automatic log_product_t log_product(input log_part_t value);
    log_product_t result;
    result.octave = value.octave;
    result.base = value.base;
    result.interpolated = 32'($signed(value.part[0])) + (32'($signed(value.part[1])) <<< 5);
    return result;
  endfunction

  function automatic logic [LogW-1:0] log_value(input log_product_t value);
    return {1'b0, value.octave, 16'd0} + LogW'(value.base) + LogW'(value.interpolated >>> 9);
  endfunction

  log_table_t   [2:0]           s18_q;
  log_part_t    [2:0]           s19_q;
  log_product_t [2:0]           s20_q;
  logic         [2:0][LogW-1:0] s21_q;

  always_ff @(posedge clk) begin
    track_q[18] <= track_q[17];
    s18_q[0] <= log_table(s17_q.signal);
    s18_q[1] <= log_table(s17_q.total);
    s18_q[2] <= log_table(s17_q.variance);

    track_q[19] <= track_q[18];
    track_q[20] <= track_q[19];
    track_q[21] <= track_q[20];
    for (int k = 0; k < 3; k++) begin
      s19_q[k] <= log_parts(s18_q[k]);
      s20_q[k] <= log_product(s19_q[k]);
      s21_q[k] <= log_value(s20_q[k]);
    end
  end

  // Stages 22 to 24: ratio in octaves, then in dB
  logic        [  LogW:0] log_sum_q;
  logic        [LogW-1:0] log_noise_q;
  logic signed [    15:0] delta_q;
  logic signed [    31:0] db_product_q;

  always_ff @(posedge clk) begin
    track_q[22] <= track_q[21];
    log_sum_q <= (LogW + 1)'(s21_q[0]) + (LogW + 1)'(s21_q[1]);
    log_noise_q <= s21_q[2];

    track_q[23] <= track_q[22];
    delta_q <= 16'(($signed({1'b0, log_sum_q}) - $signed({2'b0, log_noise_q})) >>> 8);

    track_q[24] <= track_q[23];
    db_product_q <= delta_q * DbPerOctave;
  end

  // Stage 25: estimate, signal-present flag, window restart
  always_ff @(posedge clk) begin
    logic signed [31:0] estimate;
    logic [Cn0W-1:0]    cn0;
    estimate = (db_product_q >>> 12) + 32'($signed(cn0_cfg_late.offset));
    if (!moment_pos_late) begin
      cn0 = '0;
    end else if (!noise_pos_late) begin
      cn0 = '1;
    end else if (estimate < 0) begin
      cn0 = '0;
    end else if (estimate > 32'sd65535) begin
      cn0 = '1;
    end else begin
      cn0 = estimate[Cn0W-1:0];
    end

    track_q[Estimate] <= track_q[Estimate-1];
    if (track_q[Estimate-1].cn0_step && window_end_late) begin
      track_q[Estimate].stat.cn0 <= cn0;
      if (track_q[Estimate-1].stat.present) begin
        track_q[Estimate].stat.present <= !(cn0 < cn0_cfg_late.off);
      end else begin
        track_q[Estimate].stat.present <= (cn0 >= cn0_cfg_late.on);
      end
      track_q[Estimate].stat.s2 <= '0;
      track_q[Estimate].stat.s4 <= '0;
      track_q[Estimate].stat.n  <= '0;
    end
  end

  // The code word conversion of the filters takes longer, so the estimate
  // waits for it
  always_ff @(posedge clk) begin
    for (int s = Estimate + 1; s < Stages; s++) begin
      track_q[s] <= track_q[s-1];
    end
  end

  assign state_next = track_q[Stages-1].stat;
  assign lock_lost = track_q[Stages-1].lost;

  // Phase lock for the guard watch, settled since the lock flags stage
  assign guard_complete = track_q[GuardStage].complete;
  assign guard_locked = track_q[GuardStage].stat.plock;

endmodule

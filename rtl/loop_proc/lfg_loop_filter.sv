// Carrier and code loop filters with 40-bit saturating integrators
//
// The carrier word comes from the frequency integrator plus the proportional
// term, and the code word from the code integrator plus the carrier aiding and
// the DLL proportional term. State passes unchanged for an event that did not
// complete an integration.
module lfg_loop_filter
  import lfg_pkg::*;
  import lfg_loop_pkg::*;
(
    input  logic                                clk,
    input  logic                                complete,
    input  logic         [       1:0]           order,
    input  logic         [       2:0][ErrW-1:0] err_phase,
    input  logic         [       1:0][ErrW-1:0] err_freq,
    input  logic                                freq_ok,
    input  logic         [  ErrW-1:0]           err_code,
    input  gain_cfg_t                           cfg,
    input  logic         [IntegW-1:0]           freq,
    input  logic         [IntegW-1:0]           rate,
    input  logic         [IntegW-1:0]           code,
    input  logic         [ FreqW-1:0]           base,
    input  rate_change_e                        rate_change,
    input  logic         [ FreqW-1:0]           last_car,
    input  logic         [ FreqW-1:0]           last_code,
    output logic         [IntegW-1:0]           freq_next,
    output logic         [IntegW-1:0]           rate_next,
    output logic         [IntegW-1:0]           code_next,
    output logic         [ FreqW-1:0]           car_fw,
    output logic         [ FreqW-1:0]           code_fw,
    output logic         [ FreqW-1:0]           base_next,
    output logic                                forced
);

  localparam int unsigned Stages = BackLatency;
  localparam int unsigned Last = Stages - 1;
  localparam int unsigned LowW = 20;
  localparam int unsigned UpperW = IntegW - LowW + 1;
  localparam int unsigned NumTerms = 7;
  localparam logic signed [33:0] CodeWordLimit = 34'($unsigned(CodeWordMax));
  localparam int unsigned ConvW = IntegW + 4;
  localparam int unsigned ConvSplit = 22;
  localparam logic [15:0] TenthLow = 16'h999a;
  localparam logic [15:0] TenthHigh = 16'h1999;
  localparam logic [FreqW-1:0] UpClampWord = CodeWordMax / 10;

  typedef enum int unsigned {
    TERM_PLL1 = 0,
    TERM_PLL2 = 1,
    TERM_PLL3 = 2,
    TERM_FLL1 = 3,
    TERM_FLL2 = 4,
    TERM_DLL1 = 5,
    TERM_DLL2 = 6
  } term_e;

  // Saturate a 41-bit sum to 40 bits
  function automatic logic [IntegW-1:0] sat40(input logic [IntegW:0] value);
    if (value[IntegW] != value[IntegW-1]) begin
      return {value[IntegW], {(IntegW - 1) {~value[IntegW]}}};
    end
    return value[IntegW-1:0];
  endfunction

  // Upper half of a split add, operands sign-extended to the upper width
  function automatic logic [UpperW-1:0] add_upper(input logic [UpperW-1:0] a,
                                                  input logic [UpperW-1:0] b, input logic carry);
    return a + b + UpperW'(carry);
  endfunction

  // Saturate bits 40:8 of a 41-bit sum to the 32-bit word
  function automatic logic [FreqW-1:0] sat_word(input logic [IntegW:IntegW-FreqW] value);
    if (value[IntegW] != value[IntegW-1]) begin
      return {value[IntegW], {(FreqW - 1) {~value[IntegW]}}};
    end
    return value[IntegW-1:IntegW-FreqW];
  endfunction

  // Flags of every stage
  typedef struct packed {
    logic         complete;
    logic [1:0]   order;
    rate_change_e rate_change;
  } flags_t;

  flags_t flags_q[Stages];

  always_ff @(posedge clk) begin
    flags_q[0] <= '{complete: complete, order: order, rate_change: rate_change};
    for (int s = 1; s < Stages; s++) begin
      flags_q[s] <= flags_q[s-1];
    end
  end

  // Loop state and configuration, each delayed to the stage that reads it
  logic [IntegW-1:0] freq_s8;
  logic [IntegW-1:0] rate_s4;
  logic [IntegW-1:0] code_s3;
  logic [ FreqW-1:0] base_s12;
  logic [ FreqW-1:0] last_car_s11;
  logic [ FreqW-1:0] last_code_s22;
  logic [ CoefW-1:0] aid_ratio_s13;
  logic [ShiftW-1:0] aid_shift_s17;

  lfg_loop_delay #(
      .WIDTH(IntegW),
      .DEPTH(9)
  ) u_freq_delay (
      .clk(clk),
      .d  (freq),
      .q  (freq_s8)
  );

  lfg_loop_delay #(
      .WIDTH(IntegW),
      .DEPTH(5)
  ) u_rate_delay (
      .clk(clk),
      .d  (rate),
      .q  (rate_s4)
  );

  lfg_loop_delay #(
      .WIDTH(IntegW),
      .DEPTH(4)
  ) u_code_delay (
      .clk(clk),
      .d  (code),
      .q  (code_s3)
  );

  lfg_loop_delay #(
      .WIDTH(FreqW),
      .DEPTH(13)
  ) u_base_delay (
      .clk(clk),
      .d  (base),
      .q  (base_s12)
  );

  lfg_loop_delay #(
      .WIDTH(FreqW),
      .DEPTH(12)
  ) u_last_car_delay (
      .clk(clk),
      .d  (last_car),
      .q  (last_car_s11)
  );

  lfg_loop_delay #(
      .WIDTH(FreqW),
      .DEPTH(23)
  ) u_last_code_delay (
      .clk(clk),
      .d  (last_code),
      .q  (last_code_s22)
  );

  lfg_loop_delay #(
      .WIDTH(CoefW),
      .DEPTH(14)
  ) u_aid_ratio_delay (
      .clk(clk),
      .d  (cfg.aid_ratio),
      .q  (aid_ratio_s13)
  );

  lfg_loop_delay #(
      .WIDTH(ShiftW),
      .DEPTH(18)
  ) u_aid_shift_delay (
      .clk(clk),
      .d  (cfg.aid_shift),
      .q  (aid_shift_s17)
  );

  // Stage 0: byte by byte products of the gains, with the shifts kept for
  // later. The high error byte is signed and the rest are not.
  typedef struct packed {
    logic [15:0] low_low;
    logic [16:0] high_low;
    logic [15:0] low_high;
    logic [16:0] high_high;
  } gain_bytes_t;

  typedef struct packed {
    logic                            freq_ok;
    gain_bytes_t [NumTerms-1:0]      part;
    logic [NumTerms-1:0][ShiftW-1:0] shift;
  } stage0_t;

  stage0_t s0_q;

  always_ff @(posedge clk) begin
    coef_t            coefs [NumTerms];
    logic  [ErrW-1:0] errors[NumTerms];

    coefs[TERM_PLL1]  = cfg.pll_k1;
    coefs[TERM_PLL2]  = cfg.pll_k2;
    coefs[TERM_PLL3]  = cfg.pll_k3;
    coefs[TERM_FLL1]  = cfg.fll_k1;
    coefs[TERM_FLL2]  = cfg.fll_k2;
    coefs[TERM_DLL1]  = cfg.dll_k1;
    coefs[TERM_DLL2]  = cfg.dll_k2;
    errors[TERM_PLL1] = err_phase[0];
    errors[TERM_PLL2] = err_phase[1];
    errors[TERM_PLL3] = err_phase[2];
    errors[TERM_FLL1] = err_freq[0];
    errors[TERM_FLL2] = err_freq[1];
    errors[TERM_DLL1] = err_code;
    errors[TERM_DLL2] = err_code;

    s0_q.freq_ok <= freq_ok;
    for (int t = 0; t < NumTerms; t++) begin
      s0_q.part[t].low_low <= errors[t][7:0] * coefs[t].k[7:0];
      s0_q.part[t].high_low <= 17'($signed(errors[t][15:8]) * $signed({1'b0, coefs[t].k[7:0]}));
      s0_q.part[t].low_high <= errors[t][7:0] * coefs[t].k[15:8];
      s0_q.part[t].high_high <= 17'($signed(errors[t][15:8]) * $signed({1'b0, coefs[t].k[15:8]}));
      s0_q.shift[t] <= coefs[t].s;
    end
  end

  // Stage 1: the error times each gain byte
  typedef struct packed {
    logic                            freq_ok;
    logic [NumTerms-1:0][23:0]       term_low;
    logic [NumTerms-1:0][23:0]       term_high;
    logic [NumTerms-1:0][ShiftW-1:0] shift;
  } stage1_t;

  stage1_t s1_q;

  always_ff @(posedge clk) begin
    s1_q.freq_ok <= s0_q.freq_ok;
    for (int t = 0; t < NumTerms; t++) begin
      s1_q.term_low[t] <= 24'(s0_q.part[t].low_low) + (24'($signed(s0_q.part[t].high_low)) <<< 8);
      s1_q.term_high[t] <= 24'(s0_q.part[t].low_high) + (24'($signed(
          s0_q.part[t].high_high
      )) <<< 8);
    end
    s1_q.shift <= s0_q.shift;
  end

  // Stage 2: products, the FLL terms zero without a frequency error. The
  // select follows the multiply to keep it off the path from the CORDIC.
  typedef struct packed {
    logic [NumTerms-1:0][31:0]       term;
    logic [NumTerms-1:0][ShiftW-1:0] shift;
  } stage2_t;

  stage2_t s2_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NumTerms; t++) begin
      s2_q.term[t] <= 32'($signed(s1_q.term_low[t])) + (32'($signed(s1_q.term_high[t])) <<< 8);
    end
    if (!s1_q.freq_ok) begin
      s2_q.term[TERM_FLL1] <= '0;
      s2_q.term[TERM_FLL2] <= '0;
    end
    s2_q.shift <= s1_q.shift;
  end

  // Stage 3: terms, the second-order PLL term zero below second order
  logic [NumTerms-1:0][31:0] term_s3;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NumTerms; t++) begin
      term_s3[t] <= $signed(s2_q.term[t]) >>> s2_q.shift[t];
    end
    if (flags_q[2].order < 2'd2) begin
      term_s3[TERM_PLL2] <= '0;
    end
  end

  // The proportional terms wait for the carrier and code words
  logic [31:0] pll1_s10;
  logic [31:0] dll1_s18;

  lfg_loop_delay #(
      .WIDTH(32),
      .DEPTH(7)
  ) u_pll1_delay (
      .clk(clk),
      .d  (term_s3[TERM_PLL1]),
      .q  (pll1_s10)
  );

  lfg_loop_delay #(
      .WIDTH(32),
      .DEPTH(15)
  ) u_dll1_delay (
      .clk(clk),
      .d  (term_s3[TERM_DLL1]),
      .q  (dll1_s18)
  );

  // Stage 4: integrator inputs, code integrator low half. The rate, frequency
  // and code integrators each split their 40-bit add over two stages.
  typedef struct packed {
    logic [32:0]       rate_in;
    logic [32:0]       freq_in;
    logic [LowW:0]     low_code;
    logic [31:LowW]    dll2_high;
    logic [IntegW-1:0] code;
  } stage4_t;

  stage4_t s4_q;

  always_ff @(posedge clk) begin
    s4_q.rate_in <= 33'($signed(term_s3[TERM_PLL3])) + 33'($signed(term_s3[TERM_FLL2]));
    s4_q.freq_in <= 33'($signed(term_s3[TERM_PLL2])) + 33'($signed(term_s3[TERM_FLL1]));
    s4_q.low_code <= code_s3[LowW-1:0] + term_s3[TERM_DLL2][LowW-1:0];
    s4_q.dll2_high <= term_s3[TERM_DLL2][31:LowW];
    s4_q.code <= code_s3;
  end

  // Stage 5: code integrator, rate integrator low half
  typedef struct packed {
    logic [32:LowW]    rate_in_high;
    logic [32:0]       freq_in;
    logic [LowW:0]     low;
    logic [IntegW-1:0] rate;
    logic [IntegW-1:0] code;
    logic [IntegW-1:0] code_new;
  } stage5_t;

  stage5_t s5_q;

  always_ff @(posedge clk) begin
    s5_q.code_new <= sat40(
        {
          add_upper(
              UpperW'($signed(
                  s4_q.code[IntegW-1:LowW]
              )),
              UpperW'($signed(
                  s4_q.dll2_high
              )),
              s4_q.low_code[LowW]
          ),
          s4_q.low_code[LowW-1:0]
        }
    );
    s5_q.low <= rate_s4[LowW-1:0] + s4_q.rate_in[LowW-1:0];
    s5_q.rate_in_high <= s4_q.rate_in[32:LowW];
    s5_q.freq_in <= s4_q.freq_in;
    s5_q.rate <= rate_s4;
    s5_q.code <= s4_q.code;
  end

  // Stage 6: rate integrator. Each integrator chooses between its old and
  // new value as soon as the new one is known, so later stages carry one.
  typedef struct packed {
    logic [32:0]       freq_in;
    logic [IntegW-1:0] rate_new;
    logic [IntegW-1:0] code_pre;
  } stage6_t;

  stage6_t s6_q;

  always_ff @(posedge clk) begin
    if (flags_q[5].complete && flags_q[5].order == 2'd3) begin
      s6_q.rate_new <= sat40(
          {
            add_upper(
                UpperW'($signed(
                    s5_q.rate[IntegW-1:LowW]
                )),
                UpperW'($signed(
                    s5_q.rate_in_high
                )),
                s5_q.low[LowW]
            ),
            s5_q.low[LowW-1:0]
          }
      );
    end else begin
      s6_q.rate_new <= s5_q.rate;
    end
    s6_q.code_pre <= flags_q[5].complete ? s5_q.code_new : s5_q.code;
    s6_q.freq_in  <= s5_q.freq_in;
  end

  // Stages 7 to 10: frequency integrator input, then the integrator
  typedef struct packed {
    logic [32:LowW] freq_in_high;
    logic [34:0]    rate_term;
    logic [LowW:0]  sum_low;
  } stage7_t;

  typedef struct packed {
    logic [IntegW-1:0] freq;
    logic [34:LowW]    freq_sum_high;
    logic [LowW:0]     low;
  } stage9_t;

  stage7_t              s7_q;
  logic    [      34:0] freq_sum_s8;
  stage9_t              s9_q;
  logic    [IntegW-1:0] freq_new_s10;

  always_ff @(posedge clk) begin
    logic [34:0] rate_term;
    rate_term = (flags_q[6].order == 2'd3) ? 35'($signed(s6_q.rate_new[IntegW-1:16])) : '0;
    s7_q.rate_term <= rate_term;
    s7_q.sum_low <= (LowW + 1)'(s6_q.freq_in[LowW-1:0]) + (LowW + 1)'(rate_term[LowW-1:0]);
    s7_q.freq_in_high <= s6_q.freq_in[32:LowW];

    freq_sum_s8 <= {
      (35 - LowW)'((35 - LowW)'($signed(
          s7_q.freq_in_high
      )) + s7_q.rate_term[34:LowW] + (35 - LowW)'(s7_q.sum_low[LowW])),
      s7_q.sum_low[LowW-1:0]
    };

    s9_q.low <= freq_s8[LowW-1:0] + freq_sum_s8[LowW-1:0];
    s9_q.freq_sum_high <= freq_sum_s8[34:LowW];
    s9_q.freq <= freq_s8;

    freq_new_s10 <= !flags_q[9].complete ? s9_q.freq : sat40(
        {add_upper(
            UpperW'($signed(
                s9_q.freq[IntegW-1:LowW]
            )),
            UpperW'($signed(
                s9_q.freq_sum_high
            )),
            s9_q.low[LowW]), s9_q.low[LowW-1:0]}
    );
  end

  // Stages 11 and 12: carrier word
  typedef struct packed {
    logic [IntegW-1:LowW] freq_new_high;
    logic [31:LowW]       pll1_high;
    logic [LowW:0]        low;
  } stage11_t;

  stage11_t             s11_q;
  logic     [FreqW-1:0] car_s12;

  always_ff @(posedge clk) begin
    s11_q.low <= freq_new_s10[LowW-1:0] + pll1_s10[LowW-1:0];
    s11_q.freq_new_high <= freq_new_s10[IntegW-1:LowW];
    s11_q.pll1_high <= pll1_s10[31:LowW];

    car_s12 <= !flags_q[11].complete ? last_car_s11 : sat_word(
        {add_upper(
            UpperW'($signed(
                s11_q.freq_new_high
            )),
            UpperW'($signed(
                s11_q.pll1_high
            )),
            s11_q.low[LowW]), s11_q.low[LowW-1:IntegW-FreqW]}
    );
  end

  // Stages 13 to 18: carrier aiding, the Doppler times the aiding ratio from
  // byte products, their sums in three stages, and the shift
  typedef struct packed {
    logic [2:0][1:0][15:0] plain;
    logic [1:0][16:0]      top;
  } aid_byte_t;

  typedef struct packed {
    logic [23:0] high_low;
    logic [23:0] high_high;
    logic [23:0] low_low;
    logic [23:0] low_high;
  } aid_part_t;

  logic      [    31:0] doppler_s13;
  aid_byte_t            aid_byte_s14;
  aid_part_t            aid_part_s15;
  logic      [    31:0] part_high_s16;
  logic      [    31:0] part_low_s16;
  logic      [    47:0] aid_product_s17;
  logic      [IntegW:0] aid_sum_s18;

  always_ff @(posedge clk) begin
    doppler_s13 <= car_s12 - base_s12;

    // Doppler byte d times ratio byte r, the top Doppler byte signed
    for (int d = 0; d < 3; d++) begin
      for (int r = 0; r < 2; r++) begin
        aid_byte_s14.plain[d][r] <= doppler_s13[8*d+:8] * aid_ratio_s13[8*r+:8];
      end
    end
    for (int r = 0; r < 2; r++) begin
      aid_byte_s14.top[r] <=
          17'($signed(doppler_s13[31:24]) * $signed({1'b0, aid_ratio_s13[8*r+:8]}));
    end

    aid_part_s15.low_low <= 24'(aid_byte_s14.plain[0][0]) + {aid_byte_s14.plain[0][1], 8'd0};
    aid_part_s15.low_high <= 24'(aid_byte_s14.plain[1][0]) + {aid_byte_s14.plain[1][1], 8'd0};
    aid_part_s15.high_low <= 24'(aid_byte_s14.plain[2][0]) + {aid_byte_s14.plain[2][1], 8'd0};
    aid_part_s15.high_high <= 24'($signed(
        aid_byte_s14.top[0]
    )) + (24'($signed(
        aid_byte_s14.top[1]
    )) <<< 8);

    part_high_s16 <= 32'(aid_part_s15.high_low) + (32'($signed(aid_part_s15.high_high)) <<< 8);
    part_low_s16 <= 32'(aid_part_s15.low_low) + {aid_part_s15.low_high, 8'd0};

    aid_product_s17 <= {
      32'($signed(part_high_s16) + $signed({1'b0, part_low_s16[31:16]})), part_low_s16[15:0]
    };

    aid_sum_s18 <= (IntegW + 1)'($signed(aid_product_s17) >>> aid_shift_s17);
  end

  // Stages 19 to 23: code word from the code integrator, the aiding and the
  // DLL proportional term, clamped, or the last word when the dump completed
  // nothing
  typedef struct packed {
    logic [IntegW:LowW] aid_high;
    logic [31:LowW]     dll1_high;
    logic [LowW:0]      low;
  } stage19_t;

  typedef struct packed {
    logic [IntegW:LowW]   aid_high;
    logic [IntegW-1:LowW] code_high;
    logic [LowW:0]        low;
  } stage21_t;

  stage19_t              s19_q;
  logic     [  IntegW:0] aid_sum_s20;
  stage21_t              s21_q;
  logic     [IntegW+1:0] code_sum_s22;
  logic     [ FreqW-1:0] word_in_s23;
  logic     [IntegW-1:0] code_pre_s20;

  always_ff @(posedge clk) begin
    logic [UpperW:0] upper;
    logic signed [33:0] scaled;

    s19_q.low <= aid_sum_s18[LowW-1:0] + dll1_s18[LowW-1:0];
    s19_q.aid_high <= aid_sum_s18[IntegW:LowW];
    s19_q.dll1_high <= dll1_s18[31:LowW];

    aid_sum_s20 <= {
      add_upper(s19_q.aid_high, UpperW'($signed(s19_q.dll1_high)), s19_q.low[LowW]),
      s19_q.low[LowW-1:0]
    };

    s21_q.low <= code_pre_s20[LowW-1:0] + aid_sum_s20[LowW-1:0];
    s21_q.aid_high <= aid_sum_s20[IntegW:LowW];
    s21_q.code_high <= code_pre_s20[IntegW-1:LowW];

    upper = (UpperW + 1)'($signed(s21_q.code_high)) + (UpperW + 1)'($signed(s21_q.aid_high)) +
        (UpperW + 1)'(s21_q.low[LowW]);
    code_sum_s22 <= {upper, s21_q.low[LowW-1:0]};

    scaled = 34'($signed(code_sum_s22) >>> 8);
    if (!flags_q[22].complete) begin
      word_in_s23 <= last_code_s22;
    end else if (scaled < 0) begin
      word_in_s23 <= '0;
    end else if (scaled > CodeWordLimit) begin
      word_in_s23 <= CodeWordMax;
    end else begin
      word_in_s23 <= scaled[FreqW-1:0];
    end
  end

  // Code integrator after the dump, converted for a chip-rate change. Up is
  // 8 C + 2 C in two halves, then sat40. Down is C times 0x1999_999a from six
  // partial products, top 40 bits kept.
  typedef struct packed {
    logic [IntegW-1:0]  code_pre;
    logic [ConvSplit:0] up_low;
    logic [5:0][31:0]   tenth_part;
  } stage7_conv_t;

  typedef struct packed {
    logic [IntegW-1:0]  code_pre;
    logic [ConvW-1:0]   up_sum;
    logic [33:0]        tenth_mid;
    logic signed [34:0] tenth_high;
    logic [31:0]        tenth_top;
  } stage9_conv_t;

  typedef struct packed {
    logic [IntegW-1:0]  code_pre;
    logic [IntegW-1:0]  up_code;
    logic signed [34:0] tenth_high;
    logic [31:0]        tenth_top;
  } stage10_conv_t;

  typedef struct packed {
    logic [IntegW-1:0] code_pre;
    logic [IntegW-1:0] up_code;
    logic [IntegW-1:0] down_code;
  } stage11_conv_t;

  stage7_conv_t               c7_q;
  stage7_conv_t               c8_q;
  stage9_conv_t               c9_q;
  stage10_conv_t              c10_q;
  stage11_conv_t              c11_q;
  logic          [IntegW-1:0] code_conv_s12;

  always_ff @(posedge clk) begin
    logic        [15:0] low;
    logic        [15:0] middle;
    logic signed [31:0] high;

    low = s6_q.code_pre[15:0];
    middle = s6_q.code_pre[31:16];
    high = 32'($signed(s6_q.code_pre[IntegW-1:32]));
    c7_q.code_pre <= s6_q.code_pre;
    c7_q.up_low <= (ConvSplit + 1)'({s6_q.code_pre[ConvSplit-4:0], 3'b0}) +
        (ConvSplit + 1)'({s6_q.code_pre[ConvSplit-2:0], 1'b0});
    c7_q.tenth_part[0] <= low * TenthLow;
    c7_q.tenth_part[1] <= low * TenthHigh;
    c7_q.tenth_part[2] <= middle * TenthLow;
    c7_q.tenth_part[3] <= middle * TenthHigh;
    c7_q.tenth_part[4] <= high * $signed({16'd0, TenthLow});
    c7_q.tenth_part[5] <= high * $signed({16'd0, TenthHigh});

    c8_q <= c7_q;

    c9_q.code_pre <= c8_q.code_pre;
    c9_q.up_sum <= {
      (ConvW - ConvSplit)'({c8_q.code_pre[IntegW-1], c8_q.code_pre[IntegW-1:ConvSplit-3]} +
                           {{3{c8_q.code_pre[IntegW-1]}}, c8_q.code_pre[IntegW-1:ConvSplit-1]} +
                           (ConvW - ConvSplit)'(c8_q.up_low[ConvSplit])),
      c8_q.up_low[ConvSplit-1:0]
    };
    c9_q.tenth_mid <= 34'(c8_q.tenth_part[1]) + 34'(c8_q.tenth_part[2]) +
        34'(c8_q.tenth_part[0][31:16]);
    c9_q.tenth_high <= 35'(c8_q.tenth_part[3]) + 35'($signed(c8_q.tenth_part[4]));
    c9_q.tenth_top <= c8_q.tenth_part[5];

    c10_q.code_pre <= c9_q.code_pre;
    if ($signed(c9_q.up_sum) > $signed(ConvW'({1'b0, {(IntegW - 1) {1'b1}}}))) begin
      c10_q.up_code <= {1'b0, {(IntegW - 1) {1'b1}}};
    end else if ($signed(c9_q.up_sum) < $signed(ConvW'({{5{1'b1}}, {(IntegW - 1) {1'b0}}}))) begin
      c10_q.up_code <= {1'b1, {(IntegW - 1) {1'b0}}};
    end else begin
      c10_q.up_code <= c9_q.up_sum[IntegW-1:0];
    end
    c10_q.tenth_high <= c9_q.tenth_high + 35'(c9_q.tenth_mid[33:16]);
    c10_q.tenth_top <= c9_q.tenth_top;

    c11_q.code_pre <= c10_q.code_pre;
    c11_q.up_code <= c10_q.up_code;
    c11_q.down_code <= {
      (IntegW - 16)'((IntegW - 16)'($signed(
          c10_q.tenth_high[34:16]
      )) + (IntegW - 16)'($signed(
          c10_q.tenth_top
      ))),
      c10_q.tenth_high[15:0]
    };

    case (flags_q[11].rate_change)
      RATE_UP:   code_conv_s12 <= c11_q.up_code;
      RATE_DOWN: code_conv_s12 <= c11_q.down_code;
      default:   code_conv_s12 <= c11_q.code_pre;
    endcase
  end

  // The code integrator waits for the code word
  lfg_loop_delay #(
      .WIDTH(IntegW),
      .DEPTH(9)
  ) u_code_pre_delay (
      .clk(clk),
      .d  (c11_q.code_pre),
      .q  (code_pre_s20)
  );

  // Stages 24 to 26: the code word converted on a rate change
  typedef struct packed {
    logic             word_up_over;
    logic [FreqW-1:0] word_up;
    logic [3:0][31:0] word_part;
    logic [FreqW-1:0] word_in;
  } stage24_t;

  typedef struct packed {
    logic [FreqW-1:0] word_up_sat;
    logic [33:0]      word_mid;
    logic [31:0]      word_top;
    logic [FreqW-1:0] word_in;
  } stage25_t;

  stage24_t             s24_q;
  stage25_t             s25_q;
  logic     [FreqW-1:0] word_out_s26;

  always_ff @(posedge clk) begin
    // Ten times the word passes the clamp exactly when the word passes the
    // clamp divided by ten, and below it the product fits 32 bits
    s24_q.word_up_over <= (word_in_s23 > UpClampWord);
    s24_q.word_up <= split_add(
        {word_in_s23[FreqW-4:0], 3'b0}, {word_in_s23[FreqW-2:0], 1'b0}, 1'b0
    );
    s24_q.word_part[0] <= word_in_s23[15:0] * TenthLow;
    s24_q.word_part[1] <= word_in_s23[15:0] * TenthHigh;
    s24_q.word_part[2] <= word_in_s23[31:16] * TenthLow;
    s24_q.word_part[3] <= word_in_s23[31:16] * TenthHigh;
    s24_q.word_in <= word_in_s23;

    s25_q.word_up_sat <= s24_q.word_up_over ? CodeWordMax : s24_q.word_up;
    s25_q.word_mid <= 34'(s24_q.word_part[1]) + 34'(s24_q.word_part[2]) +
        34'(s24_q.word_part[0][31:16]);
    s25_q.word_top <= s24_q.word_part[3];
    s25_q.word_in <= s24_q.word_in;

    case (flags_q[25].rate_change)
      RATE_UP:   word_out_s26 <= s25_q.word_up_sat;
      RATE_DOWN: word_out_s26 <= s25_q.word_top + FreqW'(s25_q.word_mid[33:16]);
      default:   word_out_s26 <= s25_q.word_in;
    endcase
  end

  // Results wait for the code word
  lfg_loop_delay #(
      .WIDTH(IntegW),
      .DEPTH(Last - 10)
  ) u_freq_new_delay (
      .clk(clk),
      .d  (freq_new_s10),
      .q  (freq_next)
  );

  lfg_loop_delay #(
      .WIDTH(IntegW),
      .DEPTH(Last - 6)
  ) u_rate_new_delay (
      .clk(clk),
      .d  (s6_q.rate_new),
      .q  (rate_next)
  );

  lfg_loop_delay #(
      .WIDTH(IntegW),
      .DEPTH(Last - 12)
  ) u_code_conv_delay (
      .clk(clk),
      .d  (code_conv_s12),
      .q  (code_next)
  );

  lfg_loop_delay #(
      .WIDTH(FreqW),
      .DEPTH(Last - 12)
  ) u_car_delay (
      .clk(clk),
      .d  (car_s12),
      .q  (car_fw)
  );

  lfg_loop_delay #(
      .WIDTH(FreqW),
      .DEPTH(Last - 12)
  ) u_base_out_delay (
      .clk(clk),
      .d  (base_s12),
      .q  (base_next)
  );

  assign code_fw = word_out_s26;
  assign forced  = (flags_q[Last].rate_change == RATE_UP) || (flags_q[Last].rate_change == RATE_DOWN);

endmodule

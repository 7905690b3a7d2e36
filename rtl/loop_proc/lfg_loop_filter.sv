// Carrier and code loop filters with 40-bit saturating integrators
//
// The gain terms are formed first, then the rate, frequency and code
// integrators are updated with their 40-bit adds split over two stages each.
// The carrier word comes from the frequency integrator plus the proportional
// term, and the code word from the code integrator plus the carrier aiding and
// the DLL proportional term. Gain and aiding multiplies are split into byte
// products and their sum. A switch dump that changes the chip rate also
// scales the code integrator and the code word by ten or a tenth, and the last
// four stages convert the word. State passes unchanged for an event that did
// not complete an integration.
module lfg_loop_filter
  import lfg_pkg::*;
  import lfg_loop_pkg::*;
(
    input  logic                      clk,
    input  logic                      complete,
    input  logic         [       1:0] order,
    input  logic         [  ErrW-1:0] err_phase,
    input  logic         [  ErrW-1:0] err_freq,
    input  logic                      freq_ok,
    input  logic         [  ErrW-1:0] err_code,
    input  gain_cfg_t                 cfg,
    input  logic         [IntegW-1:0] freq,
    input  logic         [IntegW-1:0] rate,
    input  logic         [IntegW-1:0] code,
    input  logic         [ FreqW-1:0] base,
    input  rate_change_e              rate_change,
    input  logic         [ FreqW-1:0] last_car,
    input  logic         [ FreqW-1:0] last_code,
    output logic         [IntegW-1:0] freq_next,
    output logic         [IntegW-1:0] rate_next,
    output logic         [IntegW-1:0] code_next,
    output logic         [ FreqW-1:0] car_fw,
    output logic         [ FreqW-1:0] code_fw,
    output logic         [ FreqW-1:0] base_next,
    output logic                      forced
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

  typedef enum int unsigned {
    TERM_PLL1 = 0,
    TERM_PLL2 = 1,
    TERM_PLL3 = 2,
    TERM_FLL1 = 3,
    TERM_FLL2 = 4,
    TERM_DLL1 = 5,
    TERM_DLL2 = 6
  } term_e;

  typedef struct packed {
    logic                            complete;
    logic                            freq_ok;
    logic [1:0]                      order;
    logic [NumTerms-1:0][31:0]       term;
    logic [NumTerms-1:0][ShiftW-1:0] shift;
    logic [ShiftW-1:0]               aid_shift;
    logic [CoefW-1:0]                aid_ratio;
    logic [IntegW-1:0]               freq;
    logic [IntegW-1:0]               rate;
    logic [IntegW-1:0]               code;
    logic [FreqW-1:0]                base;
    logic [32:0]                     rate_in;
    logic [32:0]                     freq_in;
    logic [LowW:0]                   low;
    logic [LowW:0]                   low_code;
    logic [IntegW-1:0]               rate_new;
    logic [IntegW-1:0]               freq_new;
    logic [IntegW-1:0]               code_new;
    logic [34:0]                     rate_term;
    logic [LowW:0]                   sum_low;
    logic [34:0]                     freq_sum;
    logic [NumTerms-1:0][23:0]       term_low;
    logic [NumTerms-1:0][23:0]       term_high;
    logic [3:0][23:0]                aid_part;
    logic [FreqW-1:0]                car;
    logic [31:0]                     doppler;
    logic [31:0]                     part_high;
    logic [31:0]                     part_low;
    logic [47:0]                     aid_product;
    logic [IntegW:0]                 aid_sum;
    logic [IntegW+1:0]               code_sum;
    logic [FreqW-1:0]                code_word;
    rate_change_e                    rate_change;
    logic [FreqW-1:0]                last_car;
    logic [FreqW-1:0]                last_code;
    logic [IntegW-1:0]               code_pre;
    logic [ConvSplit:0]              up_low;
    logic [ConvW-1:0]                up_sum;
    logic [IntegW-1:0]               up_code;
    logic [5:0][31:0]                tenth_part;
    logic [33:0]                     tenth_mid;
    logic signed [34:0]              tenth_high;
    logic [IntegW-1:0]               down_code;
    logic [IntegW-1:0]               code_conv;
    logic [FreqW-1:0]                car_out;
    logic [FreqW-1:0]                word_in;
    logic [35:0]                     word_up;
    logic [FreqW-1:0]                word_up_sat;
    logic [3:0][31:0]                word_part;
    logic [33:0]                     word_mid;
    logic [FreqW-1:0]                word_out;
  } stage_t;

  stage_t stage_q[Stages];
  stage_t next[Stages];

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

  always_comb begin
    coef_t                  coefs [NumTerms];
    logic signed [ErrW-1:0] errors[NumTerms];

    coefs[TERM_PLL1] = cfg.pll_k1;
    coefs[TERM_PLL2] = cfg.pll_k2;
    coefs[TERM_PLL3] = cfg.pll_k3;
    coefs[TERM_FLL1] = cfg.fll_k1;
    coefs[TERM_FLL2] = cfg.fll_k2;
    coefs[TERM_DLL1] = cfg.dll_k1;
    coefs[TERM_DLL2] = cfg.dll_k2;
    errors[TERM_PLL1] = err_phase;
    errors[TERM_PLL2] = err_phase;
    errors[TERM_PLL3] = err_phase;
    errors[TERM_FLL1] = err_freq;
    errors[TERM_FLL2] = err_freq;
    errors[TERM_DLL1] = err_code;
    errors[TERM_DLL2] = err_code;

    // Byte products of the gains, with the shifts kept for later
    next[0] = '0;
    next[0].complete = complete;
    next[0].freq_ok = freq_ok;
    next[0].order = order;
    for (int t = 0; t < NumTerms; t++) begin
      next[0].term_low[t] = 24'(errors[t] * $signed({1'b0, coefs[t].k[7:0]}));
      next[0].term_high[t] = 24'(errors[t] * $signed({1'b0, coefs[t].k[15:8]}));
      next[0].shift[t] = coefs[t].s;
    end
    next[0].aid_shift = cfg.aid_shift;
    next[0].aid_ratio = cfg.aid_ratio;
    next[0].freq = freq;
    next[0].rate = rate;
    next[0].rate_change = rate_change;
    next[0].code = code;
    next[0].base = base;
    next[0].last_car = last_car;
    next[0].last_code = last_code;

    // Products, the FLL terms zero without a frequency error. The select
    // follows the multiply to keep it off the path from the CORDIC.
    next[1] = stage_q[0];
    for (int t = 0; t < NumTerms; t++) begin
      next[1].term[t] = 32'($signed(stage_q[0].term_low[t])) +
          (32'($signed(stage_q[0].term_high[t])) <<< 8);
    end
    if (!stage_q[0].freq_ok) begin
      next[1].term[TERM_FLL1] = '0;
      next[1].term[TERM_FLL2] = '0;
    end

    // Terms
    next[2] = stage_q[1];
    for (int t = 0; t < NumTerms; t++) begin
      next[2].term[t] = $signed(stage_q[1].term[t]) >>> stage_q[1].shift[t];
    end

    // Integrator inputs, code integrator low half
    next[3] = stage_q[2];
    next[3].rate_in = 33'($signed(stage_q[2].term[TERM_PLL3])) +
        33'($signed(stage_q[2].term[TERM_FLL2]));
    next[3].freq_in = 33'(stage_q[2].order >= 2'd2 ? $signed(stage_q[2].term[TERM_PLL2]) : 32'sd0) +
        33'($signed(stage_q[2].term[TERM_FLL1]));
    next[3].low_code = stage_q[2].code[LowW-1:0] + stage_q[2].term[TERM_DLL2][LowW-1:0];

    // Code integrator, rate integrator low half
    next[4] = stage_q[3];
    next[4].code_new = sat40(
      {
        add_upper(
          UpperW'($signed(
              stage_q[3].code[IntegW-1:LowW]
          )),
          UpperW'($signed(
              stage_q[3].term[TERM_DLL2][31:LowW]
          )),
          stage_q[3].low_code[LowW]
        ),
        stage_q[3].low_code[LowW-1:0]
      }
    );
    next[4].low = stage_q[3].rate[LowW-1:0] + stage_q[3].rate_in[LowW-1:0];

    // Rate integrator. Each integrator chooses between its old and new value
    // as soon as the new one is known, so later stages carry only one.
    next[5] = stage_q[4];
    if (stage_q[4].complete && stage_q[4].order == 2'd3) begin
      next[5].rate_new = sat40(
        {
          add_upper(
            UpperW'($signed(
                stage_q[4].rate[IntegW-1:LowW]
            )),
            UpperW'($signed(
                stage_q[4].rate_in[32:LowW]
            )),
            stage_q[4].low[LowW]
          ),
          stage_q[4].low[LowW-1:0]
        }
      );
    end else begin
      next[5].rate_new = stage_q[4].rate;
    end

    // Frequency integrator input
    next[6] = stage_q[5];
    next[6].rate_term = (stage_q[5].order == 2'd3) ?
        35'($signed(stage_q[5].rate_new[IntegW-1:16])) : '0;
    next[6].sum_low = (LowW + 1)'(stage_q[5].freq_in[LowW-1:0]) + (LowW + 1)'(next[6].rate_term[LowW-1:0]);
    next[7] = stage_q[6];
    next[7].freq_sum = {
      (35 - LowW)'((35 - LowW)'($signed(
          stage_q[6].freq_in[32:LowW]
      )) + stage_q[6].rate_term[34:LowW] + (35 - LowW)'(stage_q[6].sum_low[LowW])),
      stage_q[6].sum_low[LowW-1:0]
    };

    next[8] = stage_q[7];
    next[8].low = stage_q[7].freq[LowW-1:0] + stage_q[7].freq_sum[LowW-1:0];
    next[9] = stage_q[8];
    next[9].freq_new = !stage_q[8].complete ? stage_q[8].freq : sat40(
      {add_upper(
        UpperW'($signed(
            stage_q[8].freq[IntegW-1:LowW]
        )),
        UpperW'($signed(
            stage_q[8].freq_sum[34:LowW]
        )),
        stage_q[8].low[LowW]), stage_q[8].low[LowW-1:0]}
    );

    // Carrier word
    next[10] = stage_q[9];
    next[10].low = stage_q[9].freq_new[LowW-1:0] + stage_q[9].term[TERM_PLL1][LowW-1:0];
    next[11] = stage_q[10];
    next[11].car = !stage_q[10].complete ? stage_q[10].last_car : sat_word(
      {add_upper(
        UpperW'($signed(
            stage_q[10].freq_new[IntegW-1:LowW]
        )),
        UpperW'($signed(
            stage_q[10].term[TERM_PLL1][31:LowW]
        )),
        stage_q[10].low[LowW]), stage_q[10].low[LowW-1:IntegW-FreqW]}
    );

    // Carrier aiding
    next[12] = stage_q[11];
    next[12].doppler = stage_q[11].car - stage_q[11].base;
    next[13] = stage_q[12];
    next[13].aid_part[0] =
        24'($signed(stage_q[12].doppler[31:16]) * $signed({1'b0, stage_q[12].aid_ratio[7:0]}));
    next[13].aid_part[1] =
        24'($signed(stage_q[12].doppler[31:16]) * $signed({1'b0, stage_q[12].aid_ratio[15:8]}));
    next[13].aid_part[2] = 24'(stage_q[12].doppler[15:0] * stage_q[12].aid_ratio[7:0]);
    next[13].aid_part[3] = 24'(stage_q[12].doppler[15:0] * stage_q[12].aid_ratio[15:8]);
    next[14] = stage_q[13];
    next[14].part_high = 32'($signed(stage_q[13].aid_part[0])) +
        (32'($signed(stage_q[13].aid_part[1])) <<< 8);
    next[14].part_low = 32'(stage_q[13].aid_part[2]) + {stage_q[13].aid_part[3], 8'd0};
    next[15] = stage_q[14];
    next[15].aid_product = {
      32'($signed(stage_q[14].part_high) + $signed({1'b0, stage_q[14].part_low[31:16]})),
      stage_q[14].part_low[15:0]
    };
    next[16] = stage_q[15];
    next[16].aid_sum = (IntegW + 1)'($signed(stage_q[15].aid_product) >>> stage_q[15].aid_shift);

    // Code word
    next[17] = stage_q[16];
    next[17].low = stage_q[16].aid_sum[LowW-1:0] + stage_q[16].term[TERM_DLL1][LowW-1:0];
    next[18] = stage_q[17];
    next[18].aid_sum = {
      add_upper(
        stage_q[17].aid_sum[IntegW:LowW],
        UpperW'($signed(
            stage_q[17].term[TERM_DLL1][31:LowW]
        )),
        stage_q[17].low[LowW]
      ),
      stage_q[17].low[LowW-1:0]
    };
    next[19] = stage_q[18];
    next[19].low = stage_q[18].code_pre[LowW-1:0] + stage_q[18].aid_sum[LowW-1:0];
    next[20] = stage_q[19];
    begin
      logic [UpperW:0] upper;
      upper = (UpperW + 1)'($signed(stage_q[19].code_pre[IntegW-1:LowW])) + (UpperW + 1)
          '($signed(stage_q[19].aid_sum[IntegW:LowW])) + (UpperW + 1)'(stage_q[19].low[LowW]);
      next[20].code_sum = {upper, stage_q[19].low[LowW-1:0]};
    end
    next[21] = stage_q[20];
    begin
      logic signed [33:0] scaled;
      scaled = 34'($signed(stage_q[20].code_sum) >>> 8);
      if (scaled < 0) begin
        next[21].code_word = '0;
      end else if (scaled > CodeWordLimit) begin
        next[21].code_word = CodeWordMax;
      end else begin
        next[21].code_word = scaled[FreqW-1:0];
      end
    end

    // Code integrator after the dump, for a chip-rate change
    next[5].code_pre = stage_q[4].complete ? stage_q[4].code_new : stage_q[4].code;

    // Up: 8 C + 2 C in two halves, then sat40
    next[6].up_low = (ConvSplit + 1)'({stage_q[5].code_pre[ConvSplit-4:0], 3'b0}) +
        (ConvSplit + 1)'({stage_q[5].code_pre[ConvSplit-2:0], 1'b0});
    next[8].up_sum = {
      (ConvW - ConvSplit)'({stage_q[7].code_pre[IntegW-1], stage_q[7].code_pre[IntegW-1:ConvSplit-3]}
          + {{3{stage_q[7].code_pre[IntegW-1]}}, stage_q[7].code_pre[IntegW-1:ConvSplit-1]}
          + (ConvW - ConvSplit)'(stage_q[7].up_low[ConvSplit])),
      stage_q[7].up_low[ConvSplit-1:0]
    };
    if ($signed(stage_q[8].up_sum) > $signed(ConvW'({1'b0, {(IntegW - 1) {1'b1}}}))) begin
      next[9].up_code = {1'b0, {(IntegW - 1) {1'b1}}};
    end else if ($signed(
            stage_q[8].up_sum
        ) < $signed(
            ConvW'({{5{1'b1}}, {(IntegW - 1) {1'b0}}})
        )) begin
      next[9].up_code = {1'b1, {(IntegW - 1) {1'b0}}};
    end else begin
      next[9].up_code = stage_q[8].up_sum[IntegW-1:0];
    end

    // Down: C times 0x1999_999a from six partial products, top 40 bits kept
    begin
      logic        [15:0] low;
      logic        [15:0] middle;
      logic signed [31:0] high;
      low = stage_q[5].code_pre[15:0];
      middle = stage_q[5].code_pre[31:16];
      high = 32'($signed(stage_q[5].code_pre[IntegW-1:32]));
      next[6].tenth_part[0] = low * TenthLow;
      next[6].tenth_part[1] = low * TenthHigh;
      next[6].tenth_part[2] = middle * TenthLow;
      next[6].tenth_part[3] = middle * TenthHigh;
      next[6].tenth_part[4] = high * $signed({16'd0, TenthLow});
      next[6].tenth_part[5] = high * $signed({16'd0, TenthHigh});
    end
    next[8].tenth_mid = 34'(stage_q[7].tenth_part[1]) + 34'(stage_q[7].tenth_part[2]) +
        34'(stage_q[7].tenth_part[0][31:16]);
    next[8].tenth_high = 35'(stage_q[7].tenth_part[3]) + 35'($signed(stage_q[7].tenth_part[4]));
    next[9].tenth_high = stage_q[8].tenth_high + 35'(stage_q[8].tenth_mid[33:16]);
    next[10].down_code = {
      (IntegW - 16)'((IntegW - 16)'($signed(
          stage_q[9].tenth_high[34:16]
      )) + (IntegW - 16)'($signed(
          stage_q[9].tenth_part[5]
      ))),
      stage_q[9].tenth_high[15:0]
    };
    case (stage_q[10].rate_change)
      RATE_UP:   next[11].code_conv = stage_q[10].up_code;
      RATE_DOWN: next[11].code_conv = stage_q[10].down_code;
      default:   next[11].code_conv = stage_q[10].code_pre;
    endcase

    for (int k = 22; k < Stages; k++) begin
      next[k] = stage_q[k-1];
    end

    // Words of the update: the new words, or the last ones when the dump
    // completed nothing, and the code word converted on a rate change
    next[22].car_out = stage_q[21].car;
    next[22].word_in = stage_q[21].complete ? stage_q[21].code_word : stage_q[21].last_code;
    next[23].word_up = 36'({stage_q[22].word_in, 3'b0}) + 36'({stage_q[22].word_in, 1'b0});
    next[23].word_part[0] = stage_q[22].word_in[15:0] * TenthLow;
    next[23].word_part[1] = stage_q[22].word_in[15:0] * TenthHigh;
    next[23].word_part[2] = stage_q[22].word_in[31:16] * TenthLow;
    next[23].word_part[3] = stage_q[22].word_in[31:16] * TenthHigh;
    next[24].word_up_sat = (stage_q[23].word_up > 36'(CodeWordMax)) ? CodeWordMax :
        stage_q[23].word_up[FreqW-1:0];
    next[24].word_mid = 34'(stage_q[23].word_part[1]) + 34'(stage_q[23].word_part[2]) +
        34'(stage_q[23].word_part[0][31:16]);
    case (stage_q[24].rate_change)
      RATE_UP: next[25].word_out = stage_q[24].word_up_sat;
      RATE_DOWN: next[25].word_out = stage_q[24].word_part[3] + FreqW'(stage_q[24].word_mid[33:16]);
      default: next[25].word_out = stage_q[24].word_in;
    endcase
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Stages; s++) begin
      stage_q[s] <= next[s];
    end
  end

  // Outputs
  assign freq_next = stage_q[Last].freq_new;
  assign rate_next = stage_q[Last].rate_new;
  assign base_next = stage_q[Last].base;
  assign code_next = stage_q[Last].code_conv;
  assign car_fw = stage_q[Last].car_out;
  assign code_fw = stage_q[Last].word_out;
  assign forced = (stage_q[Last].rate_change == RATE_UP) || (stage_q[Last].rate_change == RATE_DOWN);

endmodule

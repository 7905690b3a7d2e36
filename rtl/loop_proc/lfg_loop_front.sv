// Front of the loop pipeline: coherent summing, bit sync and tap powers
//
// A dump adds its ten sums into the channel's coherent sums and decides from
// the period number whether an integration ends here and whether it was
// complete. The updated front state leaves after three stages.
module lfg_loop_front
  import lfg_pkg::*;
  import lfg_loop_pkg::*;
(
    input  logic                       clk,
    input  loop_kind_e                 kind,
    input  logic                       bank,
    input  dump_evt_t                  dump,
    input  state_a_t                   state_raw,
    input  logic                       state_valid,
    input  cfg_a_t                     cfg,
    input  logic                       plock,
    input  logic                       load_full,
    input  loop_image_t                load_image,
    // Front state after the event, three cycles later
    output state_a_t                   state_next,
    // Length code that gives the dump's N, a cycle later
    output logic        [LenCodeW-1:0] len_code,
    // Discriminator inputs, eight cycles later
    output logic                       complete,
    output logic                       boundary,
    output logic                       fll_ok,
    output logic                       four_quadrant,
    output logic        [    SumW-1:0] prompt_i,
    output logic        [    SumW-1:0] prompt_q,
    output logic        [        31:0] cross_prod,
    output logic        [        31:0] dot_prod,
    output logic        [        30:0] num,
    output logic        [        29:0] den,
    output logic        [        15:0] power,
    output logic                       side_hit
);

  localparam int unsigned PromptQIdx = PromptIdx + 1;
  localparam logic [HistW-1:0] HistMax = '1;

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [NormW-1:0] norm_t;

  function automatic logic [AccW-1:0] sat_acc(input sum_t value);
    if (value > sum_t'(2 ** (AccW - 1) - 1)) return {1'b0, {(AccW - 1) {1'b1}}};
    if (value < -sum_t'(2 ** (AccW - 1))) return {1'b1, {(AccW - 1) {1'b0}}};
    return value[AccW-1:0];
  endfunction

  function automatic norm_t sat_norm(input sum_t value);
    if (value > sum_t'(32767)) return norm_t'(32767);
    if (value < sum_t'(-32768)) return norm_t'(-32768);
    return value[NormW-1:0];
  endfunction

  // Stage 1: sums, period position
  typedef struct packed {
    loop_kind_e                   kind;
    logic                         bank_change;
    logic                         bank;
    logic                         partial;
    logic [31:0]                  offset;
    logic [LenCodeW-1:0]          int_code;
    logic [4:0]                   bit_pos;
    logic                         sign;
    logic [4:0]                   cn0_shift;
    logic [NumSums-1:0][SumW-1:0] acc;
    logic [4:0]                   cnt;
    state_a_t                     old;
    cfg_a_t                       cfg;
    logic                         plock;
  } stage1_t;

  stage1_t  s1_d;
  stage1_t  s1_q;
  state_a_t state;

  // A channel never initialized reads as zeros. The sums are masked after
  // their add, which keeps the mask off the path from the state RAM.
  assign state = state_valid ? state_raw : '0;

  always_comb begin
    logic [        31:0] bit_start;
    logic [LenCodeW-1:0] int_code;
    bit_start = '0;
    int_code  = cfg.loop.int_len;
    case (cfg.loop.bit_src)
      BIT_SOFTWARE: bit_start = cfg.bit_start;
      BIT_SYNC: begin
        if (state.bs_found) begin
          bit_start = 32'(state.bs_phase);
        end else begin
          int_code = '0;
        end
      end
      default: bit_start = '0;
    endcase

    s1_d.kind = kind;
    s1_d.bank_change = (bank != state.last_bank);
    s1_d.bank = bank;
    s1_d.partial = dump.partial;
    s1_d.offset = split_add(dump.period, ~bit_start, 1'b1);
    s1_d.int_code = int_code;
    s1_d.bit_pos = mod_len(dump.period, cfg.loop.bit_len);
    s1_d.sign = dump.sums[PromptIdx][AccW-1];
    // A two-bit prompt is about 2.25 times larger, so it takes one more bit of shift
    s1_d.cn0_shift = 5'(cfg.cn0_shift) + 5'(dump.two_bit);
    for (int k = 0; k < NumSums; k++) begin
      s1_d.acc[k] = split_add(state_raw.acc[k], SumW'($signed(dump.sums[k])), 1'b0);
      if (!state_valid) s1_d.acc[k] = SumW'($signed(dump.sums[k]));
      if (dump.partial) s1_d.acc[k] = '0;
    end
    s1_d.cnt   = (state.cnt == 5'd31) ? 5'd31 : state.cnt + 5'd1;
    s1_d.old   = state;
    s1_d.cfg   = cfg;
    s1_d.plock = plock;
  end

  always_ff @(posedge clk) begin
    s1_q <= s1_d;
  end

  assign len_code = s1_q.int_code;

  // Stage 2: boundary, bit sync, C/N0 prompt
  typedef struct packed {
    loop_kind_e                     kind;
    logic                           bank;
    logic                           partial;
    logic                           boundary;
    logic                           complete;
    logic                           fll_ok;
    logic [SumW-1:0]                magnitude;
    logic [PscaleW-1:0]             pscale;
    logic [NumSums-1:0][SumW-1:0]   acc;
    logic [4:0]                     cnt;
    logic                           sign;
    logic                           sign_ok;
    logic [HistBins-1:0][HistW-1:0] hist;
    logic                           bs_found;
    logic [4:0]                     bs_phase;
    logic [NormW-1:0]               cn0_i;
    logic [NormW-1:0]               cn0_q;
    state_a_t                       old;
    comp_e                          comp;
  } stage2_t;

  stage2_t s2_d;
  stage2_t s2_q;

  always_comb begin
    logic             at_boundary;
    logic             count;
    logic [HistW-1:0] bin;
    logic [ SumW-1:0] prompt_magnitude;
    // p + 1 - S is a multiple of N exactly when p - S leaves N - 1
    at_boundary = (mod_len(s1_q.offset, s1_q.int_code) == len_periods(s1_q.int_code) - 5'd1);

    s2_d.kind = s1_q.kind;
    s2_d.bank = s1_q.bank;
    s2_d.partial = s1_q.partial;
    s2_d.boundary = at_boundary;
    s2_d.complete = (s1_q.kind == LOOP_DUMP) && at_boundary && s1_q.old.acc_ok && !s1_q.partial
        && (s1_q.cnt == len_periods(s1_q.int_code));
    s2_d.fll_ok = s1_q.old.prev_ok && !s1_q.bank_change;
    s2_d.magnitude = '0;
    for (int k = 0; k < NumSums; k++) begin
      s2_d.magnitude = s2_d.magnitude | (s1_q.acc[k] ^ {SumW{s1_q.acc[k][SumW-1]}});
    end
    s2_d.acc = s1_q.acc;
    s2_d.cnt = s1_q.cnt;

    // Record prompt scale
    prompt_magnitude = (s1_q.acc[PromptIdx] ^ {SumW{s1_q.acc[PromptIdx][SumW-1]}})
        | (s1_q.acc[PromptQIdx] ^ {SumW{s1_q.acc[PromptQIdx][SumW-1]}});
    if (|prompt_magnitude[SumW-1:AccW+1]) s2_d.pscale = 2'd3;
    else if (prompt_magnitude[AccW]) s2_d.pscale = 2'd2;
    else if (prompt_magnitude[AccW-1]) s2_d.pscale = 2'd1;
    else s2_d.pscale = 2'd0;

    // Bit sync histogram
    count = (s1_q.kind == LOOP_DUMP) && !s1_q.partial && (s1_q.cfg.loop.bit_src == BIT_SYNC) && !s1_q.old.bs_found
        && s1_q.plock && s1_q.old.sign_ok && (s1_q.sign != s1_q.old.sign);
    s2_d.hist = s1_q.old.hist;
    s2_d.bs_found = s1_q.old.bs_found;
    s2_d.bs_phase = s1_q.old.bs_phase;
    // mod_len keeps the bit position below 20, so the select needs no
    // choice for a position past the last bin
    bin = s1_q.old.hist[0];
    for (int b = 1; b < HistBins; b++) begin
      if (s1_q.bit_pos == 5'(b)) bin = s1_q.old.hist[b];
    end
    if (count) begin
      bin = (bin == HistMax) ? bin : bin + 1'b1;
      for (int b = 0; b < HistBins; b++) begin
        if (s1_q.bit_pos == 5'(b)) s2_d.hist[b] = bin;
      end
      if (bin >= s1_q.cfg.bs_thr) begin
        s2_d.bs_found = 1'b1;
        s2_d.bs_phase = s1_q.bit_pos;
      end
    end
    s2_d.sign = s1_q.partial ? s1_q.old.sign : s1_q.sign;
    s2_d.sign_ok = !s1_q.partial;

    s2_d.cn0_i = sat_norm($signed(s1_q.acc[PromptIdx]) >>> s1_q.cn0_shift);
    s2_d.cn0_q = sat_norm($signed(s1_q.acc[PromptQIdx]) >>> s1_q.cn0_shift);
    s2_d.old = s1_q.old;
    s2_d.comp = s1_q.cfg.loop.comp;
  end

  always_ff @(posedge clk) begin
    s2_q <= s2_d;
  end

  // Stage 3: scale, next front state. A complete integration is scaled to 16
  // bits with one shift.
  typedef struct packed {
    logic                          complete;
    logic                          boundary;
    logic                          fll_ok;
    logic                          four_quadrant;
    logic [NumSums-1:0][NormW-1:0] norm;
    logic [NormW-1:0]              prev_i;
    logic [NormW-1:0]              prev_q;
    logic [NormW-1:0]              cur_i;
    logic [NormW-1:0]              cur_q;
    logic [NormW-1:0]              cn0_i;
    logic [NormW-1:0]              cn0_q;
    logic [SumW-1:0]               prompt_i;
    logic [SumW-1:0]               prompt_q;
  } stage3_t;

  stage3_t  s3_d;
  stage3_t  s3_q;
  state_a_t next_d;

  always_comb begin
    logic [6:0] length;
    logic [4:0] scale;
    length = bit_length(64'(s2_q.magnitude));
    scale  = (length > 7'(NormLimit)) ? 5'(length - 7'(NormLimit)) : 5'd0;
    for (int k = 0; k < NumSums; k++) begin
      s3_d.norm[k] = NormW'($signed(s2_q.acc[k]) >>> scale);
    end
    s3_d.complete = s2_q.complete;
    s3_d.boundary = (s2_q.kind == LOOP_DUMP) && s2_q.boundary;
    s3_d.fll_ok = s2_q.fll_ok;
    s3_d.four_quadrant = (s2_q.comp == COMP_PILOT);
    s3_d.prev_i = s2_q.old.prev_i;
    s3_d.prev_q = s2_q.old.prev_q;
    // The FLL products take their own copy of the prompt, zero where the
    // filters ignore them, so the prompt flops drive only the squares
    s3_d.cur_i = (s2_q.complete && s2_q.fll_ok) ? s3_d.norm[PromptIdx] : '0;
    s3_d.cur_q = (s2_q.complete && s2_q.fll_ok) ? s3_d.norm[PromptQIdx] : '0;
    s3_d.cn0_i = s2_q.cn0_i;
    s3_d.cn0_q = s2_q.cn0_q;
    s3_d.prompt_i = s2_q.acc[PromptIdx];
    s3_d.prompt_q = s2_q.acc[PromptQIdx];

    next_d = s2_q.old;
    if (s2_q.boundary) begin
      next_d.acc = '0;
      next_d.cnt = '0;
      next_d.acc_ok = 1'b1;
    end else begin
      next_d.acc = s2_q.acc;
      next_d.cnt = s2_q.cnt;
      next_d.acc_ok = s2_q.old.acc_ok && !s2_q.partial;
    end
    next_d.last_bank = s2_q.bank;
    if (s2_q.complete) begin
      next_d.prompt_i = sat_acc($signed(s2_q.acc[PromptIdx]) >>> s2_q.pscale);
      next_d.prompt_q = sat_acc($signed(s2_q.acc[PromptQIdx]) >>> s2_q.pscale);
      next_d.pscale   = s2_q.pscale;
      next_d.prev_i   = s3_d.norm[PromptIdx];
      next_d.prev_q   = s3_d.norm[PromptQIdx];
      next_d.prev_ok  = 1'b1;
    end else if (s2_q.boundary) begin
      next_d.prev_ok = 1'b0;
    end else begin
      // A bank change empties the history until the next complete integration
      next_d.prev_ok = s2_q.fll_ok;
    end
    next_d.sign = s2_q.sign;
    next_d.sign_ok = s2_q.sign_ok;
    next_d.hist = s2_q.hist;
    next_d.bs_found = s2_q.bs_found;
    next_d.bs_phase = s2_q.bs_phase;
    if (s2_q.kind == LOOP_INIT) begin
      next_d = load_full ? image_front(load_image) : '0;
    end
  end

  always_ff @(posedge clk) begin
    s3_q <= s3_d;
    state_next <= next_d;
  end

  // Stage 4: byte by byte products of every 16x16 product
  localparam int unsigned NumProducts = NumSums + 6;

  typedef struct packed {
    logic [15:0] low_low;
    logic [16:0] high_low;
    logic [16:0] low_high;
    logic [15:0] high_high;
  } byte_products_t;

  typedef struct packed {
    logic                             complete;
    logic                             boundary;
    logic                             fll_ok;
    logic                             four_quadrant;
    byte_products_t [NumProducts-1:0] part;
    logic [SumW-1:0]                  prompt_i;
    logic [SumW-1:0]                  prompt_q;
  } stage4b_t;

  stage4b_t s4b_q;

  always_ff @(posedge clk) begin
    logic [NormW-1:0] left [NumProducts];
    logic [NormW-1:0] right[NumProducts];
    for (int k = 0; k < NumSums; k++) begin
      left[k]  = s3_q.norm[k];
      right[k] = s3_q.norm[k];
    end
    left[NumSums]    = s3_q.prev_i;
    right[NumSums]   = s3_q.cur_q;
    left[NumSums+1]  = s3_q.prev_q;
    right[NumSums+1] = s3_q.cur_i;
    left[NumSums+2]  = s3_q.prev_i;
    right[NumSums+2] = s3_q.cur_i;
    left[NumSums+3]  = s3_q.prev_q;
    right[NumSums+3] = s3_q.cur_q;
    left[NumSums+4]  = s3_q.cn0_i;
    right[NumSums+4] = s3_q.cn0_i;
    left[NumSums+5]  = s3_q.cn0_q;
    right[NumSums+5] = s3_q.cn0_q;
    // The high bytes are signed and the low bytes are not
    for (int p = 0; p < NumProducts; p++) begin
      s4b_q.part[p].low_low   <= left[p][7:0] * right[p][7:0];
      s4b_q.part[p].high_low  <= 17'($signed(left[p][15:8]) * $signed({1'b0, right[p][7:0]}));
      s4b_q.part[p].low_high  <= 17'($signed({1'b0, left[p][7:0]}) * $signed(right[p][15:8]));
      s4b_q.part[p].high_high <= 16'($signed(left[p][15:8]) * $signed(right[p][15:8]));
    end
    s4b_q.complete <= s3_q.complete;
    s4b_q.boundary <= s3_q.boundary;
    s4b_q.fll_ok <= s3_q.fll_ok;
    s4b_q.four_quadrant <= s3_q.four_quadrant;
    s4b_q.prompt_i <= s3_q.prompt_i;
    s4b_q.prompt_q <= s3_q.prompt_q;
  end

  // Stage 5: the halves of each product, split at the second operand's low byte
  typedef struct packed {
    logic                         complete;
    logic                         boundary;
    logic                         fll_ok;
    logic                         four_quadrant;
    logic [NumProducts-1:0][23:0] low;
    logic [NumProducts-1:0][23:0] high;
    logic [SumW-1:0]              prompt_i;
    logic [SumW-1:0]              prompt_q;
  } stage4p_t;

  stage4p_t s4p_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumProducts; p++) begin
      s4p_q.low[p] <= 24'(s4b_q.part[p].low_low) + (24'($signed(s4b_q.part[p].high_low)) <<< 8);
      s4p_q.high[p] <= 24'($signed(
          s4b_q.part[p].low_high
      )) + (24'($signed(
          s4b_q.part[p].high_high
      )) <<< 8);
    end
    s4p_q.complete <= s4b_q.complete;
    s4p_q.boundary <= s4b_q.boundary;
    s4p_q.fll_ok <= s4b_q.fll_ok;
    s4p_q.four_quadrant <= s4b_q.four_quadrant;
    s4p_q.prompt_i <= s4b_q.prompt_i;
    s4p_q.prompt_q <= s4b_q.prompt_q;
  end

  // Stage 6: products
  typedef struct packed {
    logic                     complete;
    logic                     boundary;
    logic                     fll_ok;
    logic                     four_quadrant;
    logic [NumSums-1:0][31:0] square;
    logic [31:0]              prev_i_cur_q;
    logic [31:0]              prev_q_cur_i;
    logic [31:0]              prev_i_cur_i;
    logic [31:0]              prev_q_cur_q;
    logic [31:0]              cn0_ii;
    logic [31:0]              cn0_qq;
    logic [SumW-1:0]          prompt_i;
    logic [SumW-1:0]          prompt_q;
  } stage4_t;

  stage4_t s4_q;

  function automatic logic [31:0] product(input logic [23:0] low, input logic [23:0] high);
    return 32'($signed(low)) + (32'($signed(high)) <<< 8);
  endfunction

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumSums; k++) begin
      s4_q.square[k] <= product(s4p_q.low[k], s4p_q.high[k]);
    end
    s4_q.prev_i_cur_q <= product(s4p_q.low[NumSums], s4p_q.high[NumSums]);
    s4_q.prev_q_cur_i <= product(s4p_q.low[NumSums+1], s4p_q.high[NumSums+1]);
    s4_q.prev_i_cur_i <= product(s4p_q.low[NumSums+2], s4p_q.high[NumSums+2]);
    s4_q.prev_q_cur_q <= product(s4p_q.low[NumSums+3], s4p_q.high[NumSums+3]);
    s4_q.cn0_ii <= product(s4p_q.low[NumSums+4], s4p_q.high[NumSums+4]);
    s4_q.cn0_qq <= product(s4p_q.low[NumSums+5], s4p_q.high[NumSums+5]);
    s4_q.complete <= s4p_q.complete;
    s4_q.boundary <= s4p_q.boundary;
    s4_q.fll_ok <= s4p_q.fll_ok;
    s4_q.four_quadrant <= s4p_q.four_quadrant;
    s4_q.prompt_i <= s4p_q.prompt_i;
    s4_q.prompt_q <= s4p_q.prompt_q;
  end

  // Stage 7: powers, cross and dot products
  typedef struct packed {
    logic                     complete;
    logic                     boundary;
    logic                     fll_ok;
    logic                     four_quadrant;
    logic [NumTaps-1:0][29:0] tap_power;
    logic [31:0]              cross_prod;
    logic [31:0]              dot_prod;
    logic [31:0]              cn0_power;
    logic [SumW-1:0]          prompt_i;
    logic [SumW-1:0]          prompt_q;
  } stage5_t;

  stage5_t s5_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NumTaps; t++) begin
      s5_q.tap_power[t] <= 30'(s4_q.square[2*t] + s4_q.square[2*t+1]);
    end
    s5_q.cross_prod <= s4_q.prev_i_cur_q - s4_q.prev_q_cur_i;
    s5_q.dot_prod <= s4_q.prev_i_cur_i + s4_q.prev_q_cur_q;
    s5_q.cn0_power <= s4_q.cn0_ii + s4_q.cn0_qq;
    s5_q.complete <= s4_q.complete;
    s5_q.boundary <= s4_q.boundary;
    s5_q.fll_ok <= s4_q.fll_ok;
    s5_q.four_quadrant <= s4_q.four_quadrant;
    s5_q.prompt_i <= s4_q.prompt_i;
    s5_q.prompt_q <= s4_q.prompt_q;
  end

  // Stage 8: DLL operands, side peak, C/N0 power
  logic [31:0] cn0_scaled;
  assign cn0_scaled = s5_q.cn0_power >> 8;

  always_ff @(posedge clk) begin
    den <= s5_q.tap_power[TAP_E] + s5_q.tap_power[TAP_L];
    num <= 31'(s5_q.tap_power[TAP_E]) - 31'(s5_q.tap_power[TAP_L]);
    power <= (cn0_scaled > 32'd65535) ? 16'hffff : cn0_scaled[15:0];
    side_hit <= (s5_q.tap_power[TAP_VE] > s5_q.tap_power[TAP_P])
        || (s5_q.tap_power[TAP_VL] > s5_q.tap_power[TAP_P]);
    complete <= s5_q.complete;
    boundary <= s5_q.boundary;
    fll_ok <= s5_q.fll_ok;
    four_quadrant <= s5_q.four_quadrant;
    cross_prod <= s5_q.cross_prod;
    dot_prod <= s5_q.dot_prod;
    prompt_i <= s5_q.prompt_i;
    prompt_q <= s5_q.prompt_q;
  end

  logic unused_switch;
  assign unused_switch = ^{dump.sw, dump.rate};

endmodule

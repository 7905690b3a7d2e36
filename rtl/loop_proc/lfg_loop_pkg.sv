// Loop processor private types and helpers
package lfg_loop_pkg;
  import lfg_pkg::*;

  typedef enum logic [1:0] {
    LOOP_DUMP  = 2'd0,
    LOOP_LATCH = 2'd1,
    LOOP_INIT  = 2'd2,
    LOOP_IMAGE = 2'd3
  } loop_kind_e;

  typedef enum logic [1:0] {
    BIT_SOFTWARE  = 2'd0,
    BIT_SYNC      = 2'd1,
    BIT_SECONDARY = 2'd2
  } bit_src_e;

  localparam int unsigned SumW = 32;
  localparam int unsigned NormW = 16;
  localparam int unsigned IntegW = 40;
  localparam int unsigned AngleW = 32;
  localparam int unsigned ErrW = 16;
  localparam int unsigned HistBins = 20;
  localparam int unsigned HistW = 8;
  localparam int unsigned LenCodeW = 3;
  localparam int unsigned CoefW = 16;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned PliW = 16;
  localparam int unsigned S2W = 24;
  localparam int unsigned S4W = 40;
  localparam int unsigned WinCountW = 8;
  localparam int unsigned SpCountW = 4;
  localparam int unsigned LatchBufDepth = 8;
  localparam int unsigned EvtFifoDepth = 8;
  localparam int unsigned NormLimit = 14;
  localparam int unsigned AidShiftMin = 8;
  localparam logic [PliW-1:0] PliInit = 16'd16384;
  localparam int unsigned PromptIdx = 2 * TAP_P;

  // Pipeline timing, in cycles after the issue cycle. The RAMs are read in
  // the cycle after issue and the front takes their data one cycle later.
  localparam int unsigned StageFront = 2;
  localparam int unsigned StageFrontOut = StageFront + 8;
  localparam int unsigned CordicLatency = 19;
  localparam int unsigned RecipLatency = 10;
  localparam int unsigned StageBack = StageFrontOut + CordicLatency;
  localparam int unsigned BackLatency = 27;
  localparam int unsigned GuardLead = 2;
  localparam int unsigned StageRetire = StageBack + BackLatency;
  localparam int unsigned StageStateAWrite = StageFront + 3;

  typedef struct packed {
    logic                sp_en;
    bit_src_e            bit_src;
    logic [LenCodeW-1:0] bit_len;
    logic [LenCodeW-1:0] int_len;
    comp_e               comp;
    logic [1:0]          order;
  } loop_cfg_t;

  // Configuration read at issue
  typedef struct packed {
    loop_cfg_t   loop;
    logic [31:0] bit_start;
    logic [7:0]  bs_thr;
    logic [3:0]  cn0_shift;
    logic [2:0]  cn0_win;
  } cfg_a_t;

  typedef struct packed {
    logic [CoefW-1:0]  k;
    logic [ShiftW-1:0] s;
  } coef_t;

  // Configuration read at the filters, gains and aiding
  typedef struct packed {
    coef_t             pll_k1;
    coef_t             pll_k2;
    coef_t             pll_k3;
    coef_t             fll_k1;
    coef_t             fll_k2;
    coef_t             dll_k1;
    coef_t             dll_k2;
    logic [CoefW-1:0]  aid_ratio;
    logic [ShiftW-1:0] aid_shift;
  } gain_cfg_t;

  // Configuration read at the filters, lock and C/N0
  typedef struct packed {
    logic [2:0]  lock_shift;
    logic [15:0] lock_on;
    logic [15:0] lock_off;
    logic [15:0] cn0_offset;
    logic [15:0] cn0_on;
    logic [15:0] cn0_off;
  } status_cfg_t;

  typedef struct packed {
    gain_cfg_t   gain;
    status_cfg_t status;
  } cfg_b_t;

  // Front state, read at issue and written four cycles later
  typedef struct packed {
    logic [NumSums-1:0][SumW-1:0]   acc;
    logic [4:0]                     cnt;
    logic                           acc_ok;
    logic                           last_bank;
    logic [NormW-1:0]               prev_i;
    logic [NormW-1:0]               prev_q;
    logic                           prev_ok;
    logic [AccW-1:0]                prompt_i;
    logic [AccW-1:0]                prompt_q;
    logic [PscaleW-1:0]             pscale;
    logic                           sign;
    logic                           sign_ok;
    logic [HistBins-1:0][HistW-1:0] hist;
    logic                           bs_found;
    logic [4:0]                     bs_phase;
  } state_a_t;

  // Loop state, read before the filters and written at retire
  typedef struct packed {
    logic [IntegW-1:0]    freq;
    logic [IntegW-1:0]    rate;
    logic [IntegW-1:0]    code;
    logic [FreqW-1:0]     base;
    logic [PliW-1:0]      pli;
    logic                 plock;
    logic                 present;
    logic                 side;
    logic [SpCountW-1:0]  sp_cnt;
    logic [SlipW-1:0]     slips;
    logic [S2W-1:0]       s2;
    logic [S4W-1:0]       s4;
    logic [WinCountW-1:0] n;
    logic [Cn0W-1:0]      cn0;
    logic                 wid;
    logic                 cn0_wait;
    logic [LenCodeW-1:0]  ilen;
    logic [FreqW-1:0]     last_car;
    logic [FreqW-1:0]     last_code;
  } state_b_t;

  // Loop state fields that the lock and C/N0 stages update
  typedef struct packed {
    logic [PliW-1:0]      pli;
    logic                 plock;
    logic                 present;
    logic                 side;
    logic [SpCountW-1:0]  sp_cnt;
    logic [SlipW-1:0]     slips;
    logic [S2W-1:0]       s2;
    logic [S4W-1:0]       s4;
    logic [WinCountW-1:0] n;
    logic [Cn0W-1:0]      cn0;
    logic                 wid;
    logic                 cn0_wait;
    logic [LenCodeW-1:0]  ilen;
  } status_t;

  function automatic status_t status_of(input state_b_t b);
    return
    '{
        pli: b.pli,
        plock: b.plock,
        present: b.present,
        side: b.side,
        sp_cnt: b.sp_cnt,
        slips: b.slips,
        s2: b.s2,
        s4: b.s4,
        n: b.n,
        cn0: b.cn0,
        wid: b.wid,
        cn0_wait: b.cn0_wait,
        ilen: b.ilen
    }
    ;
  endfunction

  // Latch event parked while it passes the pipeline
  typedef struct packed {
    latch_core_t        core;
    logic [AccW-1:0]    prompt_i;
    logic [AccW-1:0]    prompt_q;
    logic [PscaleW-1:0] pscale;
    logic               bit_known;
  } latch_park_t;

  localparam cfg_a_t CfgAReset = '{
      loop: '{
          sp_en: 1'b0,
          bit_src: BIT_SOFTWARE,
          bit_len: 3'd5,
          int_len: 3'd0,
          comp: COMP_DATA,
          order: 2'd2
      },
      bit_start: 32'd0,
      bs_thr: 8'd16,
      cn0_shift: 4'd0,
      cn0_win: 3'd4
  };

  localparam cfg_b_t CfgBReset = '{
      gain: '{
          pll_k1: '0,
          pll_k2: '0,
          pll_k3: '0,
          fll_k1: '0,
          fll_k2: '0,
          dll_k1: '0,
          dll_k2: '0,
          aid_ratio: '0,
          aid_shift: 5'd8
      },
      status: '{
          lock_shift: 3'd3,
          lock_on: 16'h0800,
          lock_off: 16'h1000,
          cn0_offset: 16'h1e00,
          cn0_on: 16'h2300,
          cn0_off: 16'h2000
      }
  };

  // Loop state image words, in the order of the state image
  typedef struct packed {
    logic [1:0][31:0]               zero;
    logic [26:0]                    zero_width;
    logic [LenCodeW-1:0]            ilen;
    logic                           cn0_wait;
    logic                           wid;
    logic [HistBins-1:0][HistW-1:0] hist;
    logic [31:0]                    s4_low;
    logic [7:0]                     s4_high;
    logic [S2W-1:0]                 s2;
    logic [5:0]                     zero_prompt_q;
    logic [PscaleW-1:0]             pscale;
    logic [AccW-1:0]                prompt_q;
    logic [6:0]                     zero_prompt_i;
    logic                           prev_ok;
    logic [AccW-1:0]                prompt_i;
    logic [NormW-1:0]               prev_q;
    logic [NormW-1:0]               prev_i;
    logic                           sign_ok;
    logic                           sign;
    logic                           last_bank;
    logic                           side;
    logic                           present;
    logic                           plock;
    logic                           bs_found;
    logic [4:0]                     bs_phase;
    logic [SpCountW-1:0]            sp_cnt;
    logic [SlipW-1:0]               slips;
    logic [Cn0W-1:0]                cn0;
    logic [PliW-1:0]                pli;
    logic [FreqW-1:0]               base;
    logic [WinCountW-1:0]           n;
    logic [7:0]                     code_high;
    logic [7:0]                     rate_high;
    logic [7:0]                     freq_high;
    logic [31:0]                    code_low;
    logic [31:0]                    rate_low;
    logic [31:0]                    freq_low;
  } image_fields_t;

  function automatic loop_image_t image_pack(input state_a_t a, input state_b_t b);
    image_fields_t f;
    f = '0;
    f.freq_low = b.freq[31:0];
    f.rate_low = b.rate[31:0];
    f.code_low = b.code[31:0];
    f.freq_high = b.freq[IntegW-1:32];
    f.rate_high = b.rate[IntegW-1:32];
    f.code_high = b.code[IntegW-1:32];
    f.n = b.n;
    f.base = b.base;
    f.pli = b.pli;
    f.cn0 = b.cn0;
    f.slips = b.slips;
    f.sp_cnt = b.sp_cnt;
    f.bs_phase = a.bs_phase;
    f.bs_found = a.bs_found;
    f.plock = b.plock;
    f.present = b.present;
    f.side = b.side;
    f.last_bank = a.last_bank;
    f.sign = a.sign;
    f.sign_ok = a.sign_ok;
    f.prev_i = a.prev_i;
    f.prev_q = a.prev_q;
    f.prompt_i = a.prompt_i;
    f.prev_ok = a.prev_ok;
    f.prompt_q = a.prompt_q;
    f.pscale = a.pscale;
    f.s2 = b.s2;
    f.s4_high = b.s4[S4W-1:32];
    f.s4_low = b.s4[31:0];
    f.hist = a.hist;
    f.wid = b.wid;
    f.cn0_wait = b.cn0_wait;
    f.ilen = b.ilen;
    return loop_image_t'(f);
  endfunction

  // A load clears the sums and the history flags
  function automatic state_a_t image_front(input loop_image_t image);
    image_fields_t f;
    state_a_t a;
    f = image_fields_t'(image);
    a = '0;
    a.last_bank = f.last_bank;
    a.prev_i = f.prev_i;
    a.prev_q = f.prev_q;
    a.prompt_i = f.prompt_i;
    a.prompt_q = f.prompt_q;
    a.pscale = f.pscale;
    a.sign = f.sign;
    a.hist = f.hist;
    a.bs_found = f.bs_found;
    a.bs_phase = f.bs_phase;
    return a;
  endfunction

  function automatic state_b_t image_back(input loop_image_t image);
    image_fields_t f;
    state_b_t b;
    f = image_fields_t'(image);
    b = '0;
    b.freq = {f.freq_high, f.freq_low};
    b.rate = {f.rate_high, f.rate_low};
    b.code = {f.code_high, f.code_low};
    b.base = f.base;
    b.pli = f.pli;
    b.plock = f.plock;
    b.present = f.present;
    b.side = f.side;
    b.sp_cnt = f.sp_cnt;
    b.slips = f.slips;
    b.s2 = f.s2;
    b.s4 = {f.s4_high, f.s4_low};
    b.n = f.n;
    b.cn0 = f.cn0;
    b.wid = f.wid;
    b.cn0_wait = f.cn0_wait;
    b.ilen = f.ilen;
    return b;
  endfunction

  // Code periods per length code
  function automatic logic [4:0] len_periods(input logic [LenCodeW-1:0] code);
    case (code)
      3'd0: return 5'd1;
      3'd1: return 5'd2;
      3'd2: return 5'd4;
      3'd3: return 5'd5;
      3'd4: return 5'd10;
      default: return 5'd20;
    endcase
  endfunction

  // Integration length divides bit length, indexed [int code][bit code]
  function automatic logic len_divides(input logic [LenCodeW-1:0] int_code,
                                       input logic [LenCodeW-1:0] bit_code);
    logic [5:0] row;
    case (int_code)
      3'd0: row = 6'b111111;
      3'd1: row = 6'b110110;
      3'd2: row = 6'b100100;
      3'd3: row = 6'b111000;
      3'd4: row = 6'b110000;
      3'd5: row = 6'b100000;
      default: row = 6'b000000;
    endcase
    return (bit_code <= 3'd5) ? row[bit_code] : 1'b0;
  endfunction

  // Residue modulo 5 through nibble sums, since 16 is 1 modulo 5
  function automatic logic [2:0] mod5(input logic [31:0] value);
    logic [6:0] nibbles;
    logic [4:0] folded;
    nibbles = '0;
    for (int i = 0; i < 8; i++) begin
      nibbles = nibbles + 7'(value[4*i+:4]);
    end
    folded = 5'(nibbles[3:0]) + 5'(nibbles[6:4]);
    if (folded >= 5'd20) folded = folded - 5'd20;
    if (folded >= 5'd10) folded = folded - 5'd10;
    if (folded >= 5'd5) folded = folded - 5'd5;
    return folded[2:0];
  endfunction

  // Residue modulo one of the six period lengths
  function automatic logic [4:0] mod_len(input logic [31:0] value, input logic [LenCodeW-1:0] code);
    case (code)
      3'd0: return 5'd0;
      3'd1: return {4'd0, value[0]};
      3'd2: return {3'd0, value[1:0]};
      3'd3: return {2'd0, mod5(value)};
      3'd4: return {1'b0, mod5({1'b0, value[31:1]}), value[0]};
      default: return {mod5({2'b0, value[31:2]}), value[1:0]};
    endcase
  endfunction

  // A 32-bit sum as a low half and an upper half formed for both carries.
  // Synthesis builds a plain 32-bit add as one ripple chain where it expects
  // time to spare, and that missed the clock behind RAM outputs and wide
  // fan-outs. Splitting into bytes instead came out slower.
  function automatic logic [31:0] split_add(input logic [31:0] a, input logic [31:0] b,
                                            input logic carry);
    logic [16:0] low;
    logic [15:0] high_plain;
    logic [15:0] high_carry;
    low = {1'b0, a[15:0]} + {1'b0, b[15:0]} + 17'(carry);
    high_plain = a[31:16] + b[31:16];
    high_carry = a[31:16] + b[31:16] + 1'b1;
    return {low[16] ? high_carry : high_plain, low[15:0]};
  endfunction

  // Position of the top set bit plus one, 0 for 0
  function automatic logic [6:0] bit_length(input logic [63:0] value);
    logic [6:0] length;
    length = '0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) length = 7'(i + 1);
    end
    return length;
  endfunction

endpackage

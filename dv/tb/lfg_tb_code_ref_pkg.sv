// Reference code sequence for the code generator tests, stepped one chip at a time
package lfg_tb_code_ref_pkg;
  import lfg_pkg::*;

  localparam int unsigned RefWindowChips = 160;
  localparam int unsigned RefWindowLead = 2;
  localparam int unsigned RefRamWords = 1024;
  localparam int unsigned RefRamBits = 256;
  localparam int unsigned RefLfsrMask = 'h3fff;

  typedef struct {
    bit          memory;
    bit          combine;
    bit          galois_a;
    bit          galois_b;
    int unsigned code_len;
    int unsigned mem_base;
    int unsigned fb_a;
    int unsigned out_a;
    int unsigned seed_a;
    int unsigned reset_a;
    int unsigned fb_b;
    int unsigned out_b;
    int unsigned seed_b;
    int unsigned reset_b;
    int unsigned sec_len;
    bit [127:0]  sec_code;
  } ref_cfg_t;

  typedef struct {
    int unsigned period;
    int unsigned chip;
    int unsigned sec;
    int unsigned lfsr_a;
    int unsigned lfsr_b;
    int unsigned count_a;
    int unsigned count_b;
  } ref_state_t;

  // Code RAM image, kept by the tests as they write it
  bit [RefRamBits-1:0] ref_ram[RefRamWords];

  function automatic ref_cfg_t ref_default_cfg();
    ref_cfg_t cfg;
    cfg = '{default: 0};
    cfg.code_len = 1023;
    cfg.reset_a = 1023;
    cfg.reset_b = 1023;
    cfg.sec_len = 1;
    return cfg;
  endfunction

  function automatic bit ref_parity(input int unsigned value);
    bit result;
    result = 0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      result ^= value[bit_index];
    end
    return result;
  endfunction

  function automatic int unsigned ref_lfsr_next(input int unsigned state,
                                                input int unsigned feedback, input bit galois);
    if (galois) begin
      return (state >> 1) ^ ((state & 1) ? feedback : 0);
    end
    return ((state << 1) | ref_parity(state & feedback)) & RefLfsrMask;
  endfunction

  function automatic bit ref_primary(input ref_cfg_t cfg, input ref_state_t state);
    int unsigned word;
    if (cfg.memory) begin
      word = cfg.mem_base + state.chip / RefRamBits;
      return ref_ram[word][state.chip%RefRamBits];
    end
    return ref_parity(
        state.lfsr_a & cfg.out_a
    ) ^ (cfg.combine & ref_parity(
        state.lfsr_b & cfg.out_b
    ));
  endfunction

  function automatic bit ref_value(input ref_cfg_t cfg, input ref_state_t state);
    return ref_primary(cfg, state) ^ cfg.sec_code[state.sec];
  endfunction

  // Start of a period
  function automatic ref_state_t ref_period_start(input ref_cfg_t cfg, input int unsigned period,
                                                  input int unsigned sec);
    ref_state_t state;
    state.period  = period;
    state.chip    = 0;
    state.sec     = sec;
    state.lfsr_a  = cfg.memory ? 0 : cfg.seed_a;
    state.lfsr_b  = cfg.memory ? 0 : cfg.seed_b;
    state.count_a = 0;
    state.count_b = 0;
    return state;
  endfunction

  // One chip forward
  function automatic ref_state_t ref_next(input ref_cfg_t cfg, input ref_state_t state);
    ref_state_t result;
    if (state.chip + 1 == cfg.code_len) begin
      return ref_period_start(cfg, state.period + 1,
                              (state.sec + 1 == cfg.sec_len) ? 0 : state.sec + 1);
    end
    result = state;
    result.chip = state.chip + 1;
    if (!cfg.memory) begin
      if (state.count_a + 1 == cfg.reset_a) begin
        result.lfsr_a  = cfg.seed_a;
        result.count_a = 0;
      end else begin
        result.lfsr_a  = ref_lfsr_next(state.lfsr_a, cfg.fb_a, cfg.galois_a);
        result.count_a = state.count_a + 1;
      end
      if (state.count_b + 1 == cfg.reset_b) begin
        result.lfsr_b  = cfg.seed_b;
        result.count_b = 0;
      end else begin
        result.lfsr_b  = ref_lfsr_next(state.lfsr_b, cfg.fb_b, cfg.galois_b);
        result.count_b = state.count_b + 1;
      end
    end
    return result;
  endfunction

  // State at chip `chip` of a period, stepped from the period start
  function automatic ref_state_t ref_state_at(input ref_cfg_t cfg, input int unsigned period,
                                              input int unsigned chip, input int unsigned sec);
    ref_state_t state;
    state = ref_period_start(cfg, period, sec);
    for (int unsigned step = 0; step < chip; step++) begin
      state = ref_next(cfg, state);
    end
    return state;
  endfunction

  // Window of 160 chips from `base` and the state `advance` chips on
  function automatic void ref_window(input ref_cfg_t cfg, input ref_state_t base,
                                     input int unsigned advance,
                                     output bit [RefWindowChips-1:0] chips, output bit wrap,
                                     output int unsigned wrap_off, output ref_state_t next);
    ref_state_t state;
    state = base;
    wrap = 0;
    wrap_off = 0;
    next = base;
    for (int unsigned offset = 0; offset < RefWindowChips; offset++) begin
      if (offset == advance) begin
        next = state;
      end
      if ((offset != 0) && (state.chip == 0)) begin
        wrap = 1;
        wrap_off = offset;
      end
      chips[offset] = ref_value(cfg, state);
      state = ref_next(cfg, state);
    end
    if (advance >= RefWindowChips) begin
      next = state;
    end
  endfunction

  // Window whose base lies in the period before a commit's target period. Chips
  // before the target period's start W come from the old configuration and
  // chips from W on are chips 0, 1, 2 of the new one with secondary index
  // sw_sec. At a chip-rate change the advance comes from the switch sample.
  typedef struct {
    bit [RefWindowChips-1:0] chips;
    bit                      wrap;
    int unsigned             wrap_off;
    ref_state_t              next;
    bit                      switched;
    bit                      old_next;
    bit                      new_prev;
    int unsigned             advance;
    int unsigned             sw_sample;
  } ref_switch_t;

  function automatic ref_switch_t ref_switch_window(
      input ref_cfg_t old_cfg, input ref_cfg_t new_cfg, input ref_state_t base,
      input int unsigned advance, input int unsigned sw_sec, input bit rate_change,
      input longint unsigned code_frac, input longint unsigned code_fw,
      input longint unsigned sw_code_fw);
    ref_switch_t result;
    ref_state_t state;
    ref_state_t old_start;
    longint unsigned total;
    int unsigned sw_sample;
    int unsigned prev_sec;
    state = base;
    result.wrap = 0;
    result.wrap_off = 0;
    for (int unsigned offset = 1; offset < RefWindowChips; offset++) begin
      state = ref_next(old_cfg, state);
      if (!result.wrap && (state.chip == 0)) begin
        result.wrap = 1;
        result.wrap_off = offset;
      end
    end
    result.switched  = result.wrap;
    result.advance   = advance;
    result.sw_sample = 512;
    if (!result.switched) begin
      ref_window(old_cfg, base, advance, result.chips, result.wrap, result.wrap_off, result.next);
      result.old_next = 0;
      result.new_prev = 0;
      return result;
    end

    // Switch sample, first sample whose prompt reaches W
    for (int unsigned n = 0; n < 512; n++) begin
      if (((64'd2 << 32) + code_frac + longint'(n) * code_fw) >> 32 >= result.wrap_off) begin
        result.sw_sample = n;
        break;
      end
    end
    // The rate changes at the switch dump, which the burst before made when
    // the prompt of the block's previous sample had reached W
    if (rate_change && result.sw_sample < 512 &&
        (((64'd2 << 32) + code_frac - code_fw) >> 32) < result.wrap_off) begin
      total = code_frac + longint'(result.sw_sample) * code_fw
          + longint'(512 - result.sw_sample) * sw_code_fw;
      result.advance = int'(total >> 32);
    end

    // Chips and the state at the next base
    state = base;
    for (int unsigned offset = 0; offset < RefWindowChips; offset++) begin
      if (offset == result.wrap_off) begin
        state = ref_period_start(new_cfg, base.period + 1, sw_sec);
      end
      if (offset == result.advance) begin
        result.next = state;
      end
      result.chips[offset] = ref_value((offset < result.wrap_off) ? old_cfg : new_cfg, state);
      state = ref_next((offset < result.wrap_off) ? old_cfg : new_cfg, state);
    end

    // Boundary chips
    old_start = ref_period_start(old_cfg, base.period + 1,
                                 (base.sec + 1 == old_cfg.sec_len) ? 0 : base.sec + 1);
    result.old_next = ref_value(old_cfg, old_start);
    prev_sec = (sw_sec == 0) ? new_cfg.sec_len - 1 : sw_sec - 1;
    result.new_prev =
        ref_value(new_cfg, ref_state_at(new_cfg, base.period, new_cfg.code_len - 1, prev_sec));
    return result;
  endfunction

  // Base two chips behind the prompt that sits `advance` chips after (chip, sec, period)
  function automatic ref_state_t ref_seek(input ref_cfg_t cfg, input int unsigned chip,
                                          input int unsigned sec, input int unsigned period,
                                          input longint unsigned advance);
    longint unsigned total;
    longint unsigned periods;
    int unsigned prompt;
    int unsigned new_period;
    int unsigned new_sec;
    total = longint'(chip) + advance;
    periods = total / cfg.code_len;
    prompt = int'(total % cfg.code_len);
    new_period = period + int'(periods);
    new_sec = int'((longint'(sec) + periods % cfg.sec_len) % cfg.sec_len);
    if (prompt < RefWindowLead) begin
      prompt = prompt + cfg.code_len - RefWindowLead;
      new_period = new_period - 1;
      new_sec = (new_sec == 0) ? cfg.sec_len - 1 : new_sec - 1;
    end else begin
      prompt = prompt - RefWindowLead;
    end
    return ref_state_at(cfg, new_period, prompt, new_sec);
  endfunction

  function automatic code_state_t ref_pack(input ref_state_t state);
    code_state_t packed_state;
    packed_state.period  = PeriodW'(state.period);
    packed_state.chip    = ChipW'(state.chip);
    packed_state.sec     = SecIdxW'(state.sec);
    packed_state.lfsr_a  = LfsrW'(state.lfsr_a);
    packed_state.lfsr_b  = LfsrW'(state.lfsr_b);
    packed_state.count_a = ChipW'(state.count_a);
    packed_state.count_b = ChipW'(state.count_b);
    return packed_state;
  endfunction

  // Register image of a configuration, offsets 0x40 to 0x7c in order
  function automatic void ref_cfg_words(input ref_cfg_t cfg, output bit [31:0] words[16]);
    words[0]  = {28'd0, cfg.galois_b, cfg.galois_a, cfg.combine, cfg.memory};
    words[1]  = cfg.code_len;
    words[2]  = cfg.mem_base;
    words[3]  = cfg.fb_a;
    words[4]  = cfg.out_a;
    words[5]  = cfg.seed_a;
    words[6]  = cfg.reset_a;
    words[7]  = cfg.fb_b;
    words[8]  = cfg.out_b;
    words[9]  = cfg.seed_b;
    words[10] = cfg.reset_b;
    words[11] = cfg.sec_len;
    words[12] = cfg.sec_code[31:0];
    words[13] = cfg.sec_code[63:32];
    words[14] = cfg.sec_code[95:64];
    words[15] = {28'd0, cfg.sec_code[99:96]};
  endfunction

endpackage

// Private types and helpers of the correlator engine
package lfg_corr_pkg;
  import lfg_pkg::*;

  localparam int unsigned NumSlots = 2;
  localparam int unsigned GroupW = $clog2(GroupsPerBurst);
  localparam int unsigned LaneW = $clog2(SamplesPerCycle);
  localparam int unsigned GroupSignW = 2 * SamplesPerCycle;
  localparam int unsigned GroupBitsW = 2 * GroupSignW;
  localparam int unsigned GroupInWordW = $clog2(SamplesPerWord / SamplesPerCycle);
  localparam int unsigned SampleBitsW = WordsPerBlock * WordW;
  localparam logic [GroupW-1:0] LastGroup = GroupW'(GroupsPerBurst - 1);

  // A position inside the chip window is an 8-bit chip index and a 32-bit
  // fraction. The integer part of j * word for j < 8 fits in three bits.
  localparam int unsigned PosIntW = 8;
  localparam int unsigned MulHiW = 3;
  localparam logic [PosIntW-1:0] PromptStart = PosIntW'(WindowLead);

  // Carrier cycles gained since the burst start. A group moves the count by
  // -4 to +4, so 64 groups and the latch lane fit in ten signed bits.
  localparam int unsigned CycleDeltaW = 10;

  // Taps other than the prompt, in tap_e order with the prompt left out
  localparam int unsigned NumOffsets = NumTaps - 1;
  localparam int unsigned OffVeryEarly = 0;
  localparam int unsigned OffEarly = 1;
  localparam int unsigned OffLate = 2;
  localparam int unsigned OffVeryLate = 3;

  // Carrier wipe index and table entry
  localparam int unsigned WipeBinW = 5;
  localparam int unsigned WipeEntryW = 3;

  // Product and partial sum widths of the eight-sample adder trees. A wiped
  // part is at most 204 in magnitude with two-bit samples (68 with one-bit),
  // and eight of them stay within 1,632.
  localparam int unsigned ProdW = 9;
  localparam int unsigned PairW = ProdW + 1;
  localparam int unsigned GroupSumW = ProdW + 3;

  // Accumulator limits
  localparam logic [AccW-1:0] AccMax = {1'b0, {(AccW - 1) {1'b1}}};
  localparam logic [AccW-1:0] AccMin = {1'b1, {(AccW - 1) {1'b0}}};

  // Descriptor fields kept for the burst
  typedef struct packed {
    logic [ChanW-1:0]             chan;
    logic                         bank;
    logic [CycleW-1:0]            car_cycles;
    logic [PhaseW-1:0]            car_phase;
    logic [CodeFracW-1:0]         code_frac;
    logic [PeriodW-1:0]           period;
    logic [ChipW-1:0]             chip;
    logic [NumSums-1:0][AccW-1:0] acc;
    logic [EpochW-1:0]            next_epoch;
    logic                         partial;
    loop_words_t                  words;
    logic [SpacingW-1:0]          spacing;
    logic                         boc;
    logic                         latch;
    logic [SampleInBlockW-1:0]    latch_off;
    logic [WindowChips-1:0]       chips;
    logic                         wrap;
    logic [WinOffW-1:0]           wrap_off;
    code_state_t                  next_code;
    logic                         switched;
    logic                         old_next;
    logic                         new_prev;
    logic                         sw_bank;
    logic [SpacingW-1:0]          sw_spacing;
    logic                         sw_boc;
    logic [FreqW-1:0]             sw_code_fw;
    rate_change_e                 sw_rate;
    logic                         rate_sw;
    logic [SampleInBlockW:0]      sw_sample;
    logic                         two_bit;
  } slot_t;

  // Per-burst constants made by the setup stages
  typedef struct packed {
    logic [SamplesPerCycle-1:0][PhaseW-1:0]    car_lo;
    logic [PhaseW-1:0]                         latch_car_lo;
    logic [MulHiW-1:0]                         latch_car_hi;
    logic [SamplesPerCycle-1:0][CodeFracW-1:0] code_lo;
    logic [SamplesPerCycle-1:0][MulHiW-1:0]    code_hi;
    logic [NumOffsets-1:0][CodeFracW-1:0]      tap_lo;
    logic [NumOffsets-1:0][PosIntW-1:0]        tap_hi;
    logic [CycleW-1:0]                         end_cycles;
    logic [PhaseW-1:0]                         end_phase;
    logic [CodeFracW-1:0]                      end_frac;
    logic [PeriodW-1:0]                        period_next;
    logic [EpochW-1:0]                         epoch_next;
    logic                                      dump_armed;
    // Taps of the new bank's samples
    logic [NumOffsets-1:0][CodeFracW-1:0]      sw_tap_lo;
    logic [NumOffsets-1:0][PosIntW-1:0]        sw_tap_hi;
    // Chip-rate change: lane offsets after the switch sample and in its
    // group, and the step from the switch group to the next
    logic [SamplesPerCycle-1:0][CodeFracW-1:0] rate_lo;
    logic [SamplesPerCycle-1:0][MulHiW-1:0]    rate_hi;
    logic [SamplesPerCycle-1:0][CodeFracW-1:0] mix_lo;
    logic [SamplesPerCycle-1:0][MulHiW-1:0]    mix_hi;
    logic [SamplesPerCycle-1:0]                mix_carry;
    logic [CodeFracW-1:0]                      join_lo;
    logic [MulHiW-1:0]                         join_hi;
    logic                                      join_carry;
  } burst_const_t;

  // Latch state collected as the latch group passes
  typedef struct packed {
    logic [CycleW-1:0]    car_cycles;
    logic [PhaseW-1:0]    car_phase;
    logic [PeriodW-1:0]   period;
    logic [ChipW-1:0]     chip;
    logic [CodeFracW-1:0] code_frac;
  } latch_part_t;

  // Which lane offsets a group uses at a chip-rate change
  typedef enum logic [1:0] {
    LANES_OLD = 2'd0,
    LANES_MIX = 2'd1,
    LANES_NEW = 2'd2
  } lane_set_e;

  // Sum of two 32-bit words and a carry in, with its carry out. Synthesis
  // builds ripple-carry adders, and a 32-bit ripple behind a select misses
  // the clock, so the per-burst sums use two halves with the high half formed
  // for both carries.
  localparam int unsigned AddW = 32;
  localparam int unsigned HalfW = AddW / 2;

  function automatic logic [AddW:0] split_add(input logic [AddW-1:0] first,
                                              input logic [AddW-1:0] second, input logic carry_in);
    logic [HalfW:0] low;
    logic [HalfW:0] high_plain;
    logic [HalfW:0] high_carried;
    low = {1'b0, first[HalfW-1:0]} + {1'b0, second[HalfW-1:0]} + (HalfW + 1)'(carry_in);
    high_plain = {1'b0, first[AddW-1:HalfW]} + {1'b0, second[AddW-1:HalfW]};
    high_carried = {1'b0, first[AddW-1:HalfW]} + {1'b0, second[AddW-1:HalfW]} + (HalfW + 1)'(1);
    return {low[HalfW] ? high_carried : high_plain, low[HalfW-1:0]};
  endfunction

  // Factors k = 0 to 8 of the chip-rate change products, one-hot
  localparam int unsigned FactorW = 4;
  localparam int unsigned NumFactors = SamplesPerCycle + 1;
  localparam int unsigned NumMixProducts = SamplesPerCycle - 1;

  // Multiple of a word as a 32-bit low word with its carry and the sum of
  // the two operands' high parts, which still takes the carry (hi_part +
  // carry is the high part of the multiple)
  typedef struct packed {
    logic [MulHiW-1:0]    hi_part;
    logic                 carry;
    logic [CodeFracW-1:0] lo;
  } multiple_t;

  // Factors of the chip-rate change products. Lane j of the switch group
  // sits at min(j, l) * V + max(j - l, 0) * V2 from the group base, and the
  // next group base at l * V + (8 - l) * V2. Lane 0 is always zero.
  typedef struct packed {
    logic [NumMixProducts-1:0][NumFactors-1:0] mix_old;
    logic [NumMixProducts-1:0][NumFactors-1:0] mix_new;
    logic [NumFactors-1:0]                     join_old;
    logic [NumFactors-1:0]                     join_new;
  } mix_sel_t;

  function automatic mix_sel_t mix_select(input logic [LaneW-1:0] switch_lane);
    mix_sel_t sel;
    logic [FactorW-1:0] old_factor;
    logic [FactorW-1:0] new_factor;
    for (int lane = 1; lane < SamplesPerCycle; lane++) begin
      if (LaneW'(lane) <= switch_lane) begin
        old_factor = FactorW'(lane);
        new_factor = '0;
      end else begin
        old_factor = FactorW'(switch_lane);
        new_factor = FactorW'(lane) - FactorW'(switch_lane);
      end
      sel.mix_old[lane-1] = NumFactors'(1) << old_factor;
      sel.mix_new[lane-1] = NumFactors'(1) << new_factor;
    end
    sel.join_old = NumFactors'(1) << switch_lane;
    sel.join_new = NumFactors'(1) << (FactorW'(SamplesPerCycle) - FactorW'(switch_lane));
    return sel;
  endfunction

  // The multiples k * word for k = 0 to 8, from the word and its 3, 5 and 7
  // multiples with their carries. Six times the word takes its whole high
  // part, so its carry is zero.
  function automatic multiple_t [NumFactors-1:0] multiple_table(
      input logic [FreqW-1:0] word, input logic [FreqW-1:0] x3, input logic [FreqW-1:0] x5,
      input logic [FreqW-1:0] x7, input logic [2:0] carry);
    multiple_t [NumFactors-1:0] table_out;
    logic      [    MulHiW-2:0] hi3;
    hi3 = (MulHiW - 1)'(word[FreqW-1]) + (MulHiW - 1)'(carry[0]);
    table_out = '0;
    table_out[1].lo = word;
    table_out[2].lo = word << 1;
    table_out[2].hi_part = MulHiW'(word[FreqW-1]);
    table_out[3].lo = x3;
    table_out[3].hi_part = MulHiW'(word[FreqW-1]);
    table_out[3].carry = carry[0];
    table_out[4].lo = word << 2;
    table_out[4].hi_part = MulHiW'(word[FreqW-1-:2]);
    table_out[5].lo = x5;
    table_out[5].hi_part = MulHiW'(word[FreqW-1-:2]);
    table_out[5].carry = carry[1];
    table_out[6].lo = x3 << 1;
    table_out[6].hi_part = {hi3, x3[FreqW-1]};
    table_out[7].lo = x7;
    table_out[7].hi_part = word[FreqW-1-:MulHiW] + {MulHiW{1'b1}};
    table_out[7].carry = carry[2];
    table_out[8].lo = word << 3;
    table_out[8].hi_part = word[FreqW-1-:MulHiW];
    return table_out;
  endfunction

  // One entry of the table, picked by a one-hot factor
  function automatic multiple_t multiple_pick(input logic [NumFactors-1:0] factor,
                                              input multiple_t [NumFactors-1:0] table_in);
    multiple_t picked;
    picked = '0;
    for (int k = 0; k < NumFactors; k++) begin
      picked = picked | (factor[k] ? table_in[k] : '0);
    end
    return picked;
  endfunction

  // Multiples j * word for j = 0 to 7 from the word, 3 * word, 5 * word and
  // 7 * word with their carries, as 32-bit low words and short high parts
  function automatic void word_multiples(input logic [FreqW-1:0] word, input logic [FreqW-1:0] x3,
                                         input logic [FreqW-1:0] x5, input logic [FreqW-1:0] x7,
                                         input logic [2:0] carry,
                                         output logic [SamplesPerCycle-1:0][CodeFracW-1:0] lo,
                                         output logic [SamplesPerCycle-1:0][MulHiW-1:0] hi);
    logic [MulHiW-1:0] hi2;
    logic [MulHiW-1:0] hi3;
    logic [MulHiW-1:0] hi4;
    hi2   = MulHiW'(word[FreqW-1]);
    hi4   = MulHiW'(word[FreqW-1-:2]);
    hi3   = hi2 + MulHiW'(carry[0]);
    lo[0] = '0;
    lo[1] = word;
    lo[2] = word << 1;
    lo[3] = x3;
    lo[4] = word << 2;
    lo[5] = x5;
    lo[6] = x3 << 1;
    lo[7] = x7;
    hi[0] = '0;
    hi[1] = '0;
    hi[2] = hi2;
    hi[3] = hi3;
    hi[4] = hi4;
    hi[5] = hi4 + MulHiW'(carry[1]);
    hi[6] = {hi3[MulHiW-2:0], x3[FreqW-1]};
    hi[7] = word[FreqW-1-:MulHiW] + {MulHiW{1'b1}} + MulHiW'(carry[2]);
  endfunction

  // Table value of entry r, the cosine of bin r in the first quarter and the
  // sine of bin 7 - r
  function automatic logic [ProdW-1:0] wipe_size(input logic [WipeEntryW-1:0] entry,
                                                 input logic magnitude);
    logic [ProdW-1:0] size;
    case (entry)
      3'd0: size = ProdW'(48);
      3'd1: size = ProdW'(46);
      3'd2: size = ProdW'(43);
      3'd3: size = ProdW'(37);
      3'd4: size = ProdW'(31);
      3'd5: size = ProdW'(22);
      3'd6: size = ProdW'(14);
      default: size = ProdW'(5);
    endcase
    return magnitude ? ProdW'(3 * size) : size;
  endfunction

  // One term of the wipe, a table value with its sign, weighed by 3 when the
  // sample's magnitude bit is set
  function automatic logic signed [ProdW-1:0] wipe_term(
      input logic [WipeEntryW-1:0] entry, input logic negative, input logic magnitude);
    logic signed [ProdW-1:0] size;
    size = $signed(wipe_size(entry, magnitude));
    return negative ? -size : size;
  endfunction

  // Wiped sample for one of 32 carrier phases. A quarter turn maps (cos, sin)
  // to (-sin, cos), so odd quarters swap the entries of the two terms. The
  // terms are constants of the index, signs and magnitudes, so the one add is
  // the only arithmetic.
  function automatic logic [1:0][ProdW-1:0] wipe(input logic sign_i, input logic sign_q,
                                                 input logic mag_i, input logic mag_q,
                                                 input logic [WipeBinW-1:0] index);
    logic        [           1:0] quarter;
    logic        [WipeEntryW-1:0] cos_entry;
    logic        [WipeEntryW-1:0] sin_entry;
    logic                         cos_negative;
    logic                         sin_negative;
    logic signed [     ProdW-1:0] wiped_i;
    logic signed [     ProdW-1:0] wiped_q;
    quarter = index[WipeBinW-1-:2];
    cos_entry = index[WipeEntryW-1:0] ^ {WipeEntryW{quarter[0]}};
    sin_entry = ~cos_entry;
    cos_negative = quarter[1] != quarter[0];
    sin_negative = quarter[1];
    wiped_i = wipe_term(cos_entry, cos_negative ^ sign_i, mag_i) +
        wipe_term(sin_entry, sin_negative ^ sign_q, mag_q);
    wiped_q = wipe_term(cos_entry, cos_negative ^ sign_q, mag_q) -
        wipe_term(sin_entry, sin_negative ^ sign_i, mag_i);
    return {wiped_q, wiped_i};
  endfunction

endpackage

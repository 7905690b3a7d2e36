// Carrier and code NCOs, tap positions and replica chips of the correlator engine
//
// We step both NCOs by eight samples a cycle, then form the sample phases, add
// the tap offsets and pick the chips from the window, one stage each, and
// gather the latch state on the way. A burst that switches bank takes the new
// bank's fields from its switch sample on.
module lfg_corr_front
  import lfg_pkg::*;
  import lfg_corr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slots
    input slot_t          [NumSlots-1:0] slots,
    input burst_const_t   [NumSlots-1:0] consts,
    input burst_samples_t [NumSlots-1:0] samples,

    // Burst start and group issue
    input logic              start,
    input logic              start_tag,
    input logic              s1_valid,
    input logic              s1_first,
    input logic              s1_last,
    input logic              s1_tag,
    input logic [GroupW-1:0] s1_group,

    // Group leaving the fourth stage
    output logic                                     s5_valid,
    output logic                                     s5_first,
    output logic                                     s5_last,
    output logic                                     s5_tag,
    output logic [     GroupBitsW-1:0]               s5_samples,
    output logic [SamplesPerCycle-1:0][WipeBinW-1:0] s5_wipe,
    output logic [SamplesPerCycle-1:0][ NumTaps-1:0] s5_replica,
    output logic [SamplesPerCycle-1:0]               s5_dump_side,
    output logic                                     s5_latch,
    output logic [          LaneW-1:0]               s5_lane,

    // Latch state per slot, and the code fraction after the last sample
    output latch_part_t [NumSlots-1:0] latch_parts,
    output logic [NumSlots-1:0][CodeFracW-1:0] run_end_frac
);

  localparam int unsigned NcoW = 32;
  localparam int unsigned WindowSpan = 2 ** PosIntW;

  // Wipe dither of 64 levels, the tick's lane and low group bits
  localparam int unsigned DitherW = 6;
  localparam int unsigned DitherGroupW = DitherW - LaneW;
  localparam int unsigned WipeTopW = WipeBinW + DitherW + 1;

  // Stage 1: group bases
  logic      [           NcoW-1:0]           car_phase_q;
  logic                                      car_carry_q;
  logic      [    CycleDeltaW-1:0]           cycle_delta_q;
  logic      [           NcoW-1:0]           code_frac_q;
  logic                                      code_carry_q;
  logic      [        PosIntW-1:0]           code_int_q;
  logic      [           NcoW-1:0]           car_fw1;
  logic      [           MulHiW:0]           car_step_hi;
  logic      [           NcoW-1:0]           code_fw1;
  logic      [    SampleBitsW-1:0]           samples1;
  logic      [   WordInBlockW-1:0]           group_word1;
  logic      [   GroupInWordW-1:0]           group_lane1;

  // Chip-rate change. In the burst that makes the switch dump, the group step
  // and the lane offsets change to the second code word after the switch
  // sample, so the prompt runs on from P(n_d) at the new rate.
  logic                                      rate1;
  logic      [         GroupW-1:0]           switch_group1;
  logic      [           NcoW-1:0]           rate_fw1;
  logic      [           NcoW-1:0]           join_lo1;
  logic      [         MulHiW-1:0]           join_hi1;
  logic      [           NcoW-1:0]           latch_car_lo1;
  logic                                      rate_start;
  logic      [         GroupW-1:0]           switch_group_start;
  logic      [           NcoW-1:0]           code_fw_start;
  lane_set_e                                 lane_set_start;
  lane_set_e                                 lane_set_next;
  logic      [           GroupW:0]           group_next;

  // Step out of the group in stage 1, picked a cycle ahead
  lane_set_e                                 lane_set_q;
  logic      [           NcoW-1:0]           code_step_q;
  logic      [         MulHiW-1:0]           step_hi_q;
  logic      [         MulHiW-1:0]           code_step_hi_q;
  logic      [SamplesPerCycle-1:0][NcoW-1:0] lane_lo1;
  logic      [SamplesPerCycle-1:0][MulHiW:0] lane_hi1;

  // Burst start
  always_comb begin
    rate_start = slots[start_tag].rate_sw && consts[start_tag].dump_armed;
    switch_group_start = GroupW'(slots[start_tag].sw_sample >> LaneW);
    code_fw_start = slots[start_tag].words.code_fw;
    lane_set_start = (rate_start && (switch_group_start == '0)) ? LANES_MIX : LANES_OLD;
  end

  // The burst's words are copied at its start, so the slot select and its
  // fan-out stay ahead of the 32-bit group adds
  always_ff @(posedge clk) begin
    if (start) begin
      car_fw1       <= slots[start_tag].words.car_fw;
      code_fw1      <= code_fw_start;
      rate1         <= rate_start;
      switch_group1 <= switch_group_start;
      rate_fw1      <= slots[start_tag].sw_code_fw;
      join_lo1      <= consts[start_tag].join_lo;
      join_hi1      <= consts[start_tag].join_hi + MulHiW'(consts[start_tag].join_carry);
      latch_car_lo1 <= consts[start_tag].latch_car_lo;
    end
  end

  // Lane set of the group after the one in stage 1
  always_comb begin
    group_next    = {1'b0, s1_group} + (GroupW + 1)'(1);
    lane_set_next = LANES_OLD;
    if (rate1 && (group_next == {1'b0, switch_group1})) begin
      lane_set_next = LANES_MIX;
    end else if (rate1 && (group_next > {1'b0, switch_group1})) begin
      lane_set_next = LANES_NEW;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      lane_set_q <= lane_set_start;
      if (lane_set_start == LANES_MIX) begin
        code_step_q <= consts[start_tag].join_lo;
        step_hi_q   <= consts[start_tag].join_hi + MulHiW'(consts[start_tag].join_carry);
      end else begin
        code_step_q <= code_fw_start << 3;
        step_hi_q   <= code_fw_start[NcoW-1-:MulHiW];
      end
    end else if (s1_valid) begin
      lane_set_q <= lane_set_next;
      case (lane_set_next)
        LANES_MIX: begin
          code_step_q <= join_lo1;
          step_hi_q   <= join_hi1;
        end
        LANES_NEW: begin
          code_step_q <= rate_fw1 << 3;
          step_hi_q   <= rate_fw1[NcoW-1-:MulHiW];
        end
        default: begin
          code_step_q <= code_fw1 << 3;
          step_hi_q   <= code_fw1[NcoW-1-:MulHiW];
        end
      endcase
    end
  end

  // Lane offsets of the group, for the adds of stage 2
  always_comb begin
    for (int lane = 0; lane < SamplesPerCycle; lane++) begin
      case (lane_set_q)
        LANES_MIX: begin
          lane_lo1[lane] = consts[s1_tag].mix_lo[lane];
          lane_hi1[lane] = {1'b0, consts[s1_tag].mix_hi[lane]}
              + (MulHiW + 1)'(consts[s1_tag].mix_carry[lane]);
        end
        LANES_NEW: begin
          lane_lo1[lane] = consts[s1_tag].rate_lo[lane];
          lane_hi1[lane] = (MulHiW + 1)'(consts[s1_tag].rate_hi[lane]);
        end
        default: begin
          lane_lo1[lane] = consts[s1_tag].code_lo[lane];
          lane_hi1[lane] = (MulHiW + 1)'(consts[s1_tag].code_hi[lane]);
        end
      endcase
    end
  end

  assign car_step_hi = {car_fw1[NcoW-1], car_fw1[NcoW-1-:MulHiW]} + (MulHiW + 1)'(car_carry_q);
  assign samples1 = samples[s1_tag];

  // A group's signs and magnitudes lie in the two halves of one ring word
  assign group_word1 = s1_group[GroupW-1:GroupInWordW];
  assign group_lane1 = s1_group[GroupInWordW-1:0];

  always_ff @(posedge clk) begin
    if (start) begin
      car_phase_q <= slots[start_tag].car_phase;
      code_frac_q <= slots[start_tag].code_frac;
    end else if (s1_valid) begin
      {car_carry_q, car_phase_q} <= {1'b0, car_phase_q} + {1'b0, car_fw1 << 3};
      {code_carry_q, code_frac_q} <= {1'b0, code_frac_q} + {1'b0, code_step_q};
      code_step_hi_q <= step_hi_q;
    end
  end

  // Code fraction after the last sample, which is the end fraction of a
  // burst with a chip-rate change
  logic last1_q;
  logic last_tag1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last1_q <= 1'b0;
    end else begin
      last1_q <= s1_valid && s1_last;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid && s1_last) begin
      last_tag1_q <= s1_tag;
    end
    if (last1_q) begin
      run_end_frac[last_tag1_q] <= code_frac_q;
    end
  end

  // The 32-bit phase and code fraction step in the cycle the group issues. The
  // short high parts (cycles gained since the burst start, chip index) follow
  // a cycle later from the registered carry, in line with the group in stage 2.
  always_ff @(posedge clk) begin
    if (s1_valid) begin
      if (s1_first) begin
        cycle_delta_q <= '0;
        code_int_q <= PromptStart;
      end else begin
        cycle_delta_q <= cycle_delta_q
            + {{(CycleDeltaW - MulHiW - 1) {car_step_hi[MulHiW]}}, car_step_hi};
        code_int_q <= code_int_q + PosIntW'(code_step_hi_q) + PosIntW'(code_carry_q);
      end
    end
  end

  logic                                 s2_valid_q;
  logic                                 s2_first_q;
  logic                                 s2_last_q;
  logic                                 s2_tag_q;
  logic [         GroupW-1:0]           s2_group_q;
  logic [           NcoW-1:0]           s2_phase_q;
  logic [           NcoW-1:0]           s2_frac_q;
  logic [     GroupBitsW-1:0]           s2_samples_q;
  logic [SamplesPerCycle-1:0][NcoW-1:0] s2_lane_lo_q;
  logic [SamplesPerCycle-1:0][MulHiW:0] s2_lane_hi_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_first_q <= s1_first;
      s2_last_q <= s1_last;
      s2_tag_q <= s1_tag;
      s2_group_q <= s1_group;
      s2_phase_q <= car_phase_q;
      s2_frac_q <= code_frac_q;
      s2_samples_q <= {
        samples1[WordW*group_word1+SignWordW+GroupSignW*group_lane1+:GroupSignW],
        samples1[WordW*group_word1+GroupSignW*group_lane1+:GroupSignW]
      };
      s2_lane_lo_q <= lane_lo1;
      s2_lane_hi_q <= lane_hi1;
    end
  end

  // Stage 2: sample phases and the latch lane
  // The index comes with the seven phase bits below it, where the dither lands
  function automatic logic [WipeTopW-1:0] wipe_index(input logic [NcoW-1:0] base,
                                                     input logic [NcoW-1:0] offset);
    return WipeTopW'((base + offset) >> (NcoW - WipeTopW));
  endfunction

  logic [SamplesPerCycle-1:0][    NcoW-1:0] code_sample;
  logic [SamplesPerCycle-1:0]               code_sample_carry;
  logic [SamplesPerCycle-1:0][WipeTopW-1:0] wipe2;
  logic                                     latch2;
  logic [          LaneW-1:0]               lane2;
  logic [           NcoW-1:0]               latch_phase2;
  logic                                     latch_carry2;
  logic [SamplesPerCycle-1:0][    NcoW-1:0] lane_lo2;
  logic [SamplesPerCycle-1:0][    MulHiW:0] lane_hi2;
  logic [SamplesPerCycle-1:0]               new2;

  always_comb begin
    for (int lane = 0; lane < SamplesPerCycle; lane++) begin
      lane_lo2[lane] = s2_lane_lo_q[lane];
      lane_hi2[lane] = s2_lane_hi_q[lane];
      wipe2[lane] = wipe_index(s2_phase_q, consts[s2_tag_q].car_lo[lane]);
      {code_sample_carry[lane], code_sample[lane]} = {1'b0, s2_frac_q} + {1'b0, lane_lo2[lane]};
      new2[lane] = slots[s2_tag_q].switched &&
          ({1'b0, s2_group_q, LaneW'(lane)} >= slots[s2_tag_q].sw_sample);
    end
    latch2 = slots[s2_tag_q].latch
        && (s2_group_q == slots[s2_tag_q].latch_off[SampleInBlockW-1:LaneW]);
    lane2 = slots[s2_tag_q].latch_off[LaneW-1:0];
    {latch_carry2, latch_phase2} = {1'b0, s2_phase_q} + {1'b0, latch_car_lo1};
  end

  logic                                     s3_valid_q;
  logic                                     s3_first_q;
  logic                                     s3_last_q;
  logic                                     s3_tag_q;
  logic [     GroupBitsW-1:0]               s3_samples_q;
  logic [SamplesPerCycle-1:0][WipeTopW-1:0] s3_wipe_q;
  logic [   DitherGroupW-1:0]               s3_dither_group_q;
  logic [SamplesPerCycle-1:0][    NcoW-1:0] s3_code_q;
  logic [SamplesPerCycle-1:0]               s3_code_carry_q;
  logic [        PosIntW-1:0]               s3_int_q;
  logic                                     s3_latch_q;
  logic [          LaneW-1:0]               s3_lane_q;
  logic [           NcoW-1:0]               s3_latch_phase_q;
  logic                                     s3_latch_carry_q;
  logic [    CycleDeltaW-1:0]               s3_latch_delta_q;
  logic [SamplesPerCycle-1:0][    MulHiW:0] s3_lane_hi_q;
  logic [SamplesPerCycle-1:0]               s3_new_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_first_q <= s2_first_q;
      s3_last_q <= s2_last_q;
      s3_tag_q <= s2_tag_q;
      s3_samples_q <= s2_samples_q;
      s3_wipe_q <= wipe2;
      s3_dither_group_q <= s2_group_q[DitherGroupW-1:0];
      s3_code_q <= code_sample;
      s3_code_carry_q <= code_sample_carry;
      s3_int_q <= code_int_q;
      s3_latch_q <= latch2;
      s3_lane_q <= lane2;
      s3_latch_phase_q <= latch_phase2;
      s3_latch_carry_q <= latch_carry2;
      s3_latch_delta_q <= cycle_delta_q;
      s3_lane_hi_q <= lane_hi2;
      s3_new_q <= new2;
    end
  end

  // Stage 3: chip index of each sample, tap fractions, latch carrier, wipe index
  //
  // Samples from the switch sample on take the new bank's tap offsets.
  //
  // The wipe index takes a dither of one table bin from the sample tick
  // modulo 64 (the group and lane, as a block starts on a multiple of 512),
  // bit-reversed and spread over the odd multiples of 2^20 from -63 to +63,
  // so its mean is zero. Without it a slowly turning carrier keeps every
  // sample of an integration in one bin, and the loop locks to the table
  // rather than to the signal. Only the top bits of the phase take the
  // dither, because its low 20 bits are zero.
  function automatic logic [WipeTopW-1:0] wipe_dither(input logic [DitherW-1:0] level);
    logic [DitherW-1:0] reversed;
    for (int position = 0; position < DitherW; position++) begin
      reversed[position] = level[DitherW-1-position];
    end
    return WipeTopW'($signed({~reversed[DitherW-1], reversed[DitherW-2:0], 1'b1}));
  endfunction

  logic [SamplesPerCycle-1:0][WipeTopW-1:0] wipe_sum3;
  logic [SamplesPerCycle-1:0][WipeBinW-1:0] wipe3;

  always_comb begin
    for (int lane = 0; lane < SamplesPerCycle; lane++) begin
      wipe_sum3[lane] = s3_wipe_q[lane] + wipe_dither({s3_dither_group_q, LaneW'(lane)});
      wipe3[lane] = wipe_sum3[lane][WipeTopW-1-:WipeBinW];
    end
  end

  logic [SamplesPerCycle-1:0][   PosIntW-1:0]              prompt3;
  logic [SamplesPerCycle-1:0][NumOffsets-1:0]              tap_carry3;
  logic [SamplesPerCycle-1:0][NumOffsets-1:0][PosIntW-1:0] tap_hi3;
  logic [SamplesPerCycle-1:0][   NumTaps-1:0]              half3;
  logic [           NcoW-1:0]                              tap_frac;
  logic [           NcoW-1:0]                              tap_lo3;
  logic [    CycleDeltaW-1:0]                              latch_delta3;
  logic [         MulHiW-1:0]                              latch_hi3;
  logic [           MulHiW:0]                              latch_step3;

  always_comb begin
    for (int lane = 0; lane < SamplesPerCycle; lane++) begin
      prompt3[lane] = s3_int_q + PosIntW'(s3_lane_hi_q[lane]) + PosIntW'(s3_code_carry_q[lane]);
      for (int off = 0; off < NumOffsets; off++) begin
        tap_lo3 = s3_new_q[lane] ? consts[s3_tag_q].sw_tap_lo[off] : consts[s3_tag_q].tap_lo[off];
        {tap_carry3[lane][off], tap_frac} = {1'b0, s3_code_q[lane]} + {1'b0, tap_lo3};
        tap_hi3[lane][off] = s3_new_q[lane] ? consts[s3_tag_q].sw_tap_hi[off] :
            consts[s3_tag_q].tap_hi[off];
        half3[lane][(off<int'(TAP_P))?off : off+1] = tap_frac[NcoW-1];
      end
      half3[lane][TAP_P] = s3_code_q[lane][NcoW-1];
    end
    latch_hi3 = consts[s3_tag_q].latch_car_hi;
    latch_step3 = {latch_hi3[MulHiW-1], latch_hi3} + (MulHiW + 1)'(s3_latch_carry_q);
    latch_delta3 = s3_latch_delta_q
        + {{(CycleDeltaW - MulHiW - 1) {latch_step3[MulHiW]}}, latch_step3};
  end

  logic                                                    s4_valid_q;
  logic                                                    s4_first_q;
  logic                                                    s4_last_q;
  logic                                                    s4_tag_q;
  logic [     GroupBitsW-1:0]                              s4_samples_q;
  logic [SamplesPerCycle-1:0][  WipeBinW-1:0]              s4_wipe_q;
  logic [SamplesPerCycle-1:0][   PosIntW-1:0]              s4_prompt_q;
  logic [SamplesPerCycle-1:0][NumOffsets-1:0]              s4_tap_carry_q;
  logic [SamplesPerCycle-1:0][NumOffsets-1:0][PosIntW-1:0] s4_tap_hi_q;
  logic [SamplesPerCycle-1:0][   NumTaps-1:0]              s4_half_q;
  logic                                                    s4_latch_q;
  logic [          LaneW-1:0]                              s4_lane_q;
  logic [    CycleDeltaW-1:0]                              s4_latch_delta_q;
  logic [SamplesPerCycle-1:0]                              s4_new_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_first_q <= s3_first_q;
      s4_last_q <= s3_last_q;
      s4_tag_q <= s3_tag_q;
      s4_samples_q <= s3_samples_q;
      s4_wipe_q <= wipe3;
      s4_prompt_q <= prompt3;
      s4_tap_carry_q <= tap_carry3;
      s4_tap_hi_q <= tap_hi3;
      s4_half_q <= half3;
      s4_latch_q <= s3_latch_q;
      s4_lane_q <= s3_lane_q;
      s4_latch_delta_q <= latch_delta3;
      s4_new_q <= s3_new_q;
    end
  end

  // Stage 4: tap chip indices, replica values, period start. Samples from the
  // switch sample on take the new bank's BOC flag, and the window's two
  // boundary chips replace the chips that taps reach across the switch.
  logic [     WindowSpan-1:0]              chips4;
  logic                                    boc4;
  logic                                    sw_boc4;
  logic                                    chip4;
  logic [        PosIntW-1:0]              tap_hi4;
  logic                                    wrap4;
  logic [        WinOffW-1:0]              wrap_off4;
  logic [SamplesPerCycle-1:0][NumTaps-1:0] replica4;
  logic [SamplesPerCycle-1:0]              past_wrap4;
  logic [SamplesPerCycle-1:0]              dump_side4;
  logic [        PosIntW-1:0]              tap_index;
  logic [        PosIntW-1:0]              latch_prompt4;
  logic [        PosIntW-1:0]              latch_next_chip4;
  logic [          ChipW-1:0]              latch_chip4;
  logic [        PeriodW-1:0]              latch_period4;

  // Chips past the window read as 0. Only a code word above the
  // specification's limit can reach them.
  assign chips4 = {{(WindowSpan - WindowChips) {1'b0}}, slots[s4_tag_q].chips};
  assign boc4 = slots[s4_tag_q].boc;
  assign sw_boc4 = slots[s4_tag_q].sw_boc;
  assign wrap4 = slots[s4_tag_q].wrap;
  assign wrap_off4 = slots[s4_tag_q].wrap_off;

  always_comb begin
    for (int lane = 0; lane < SamplesPerCycle; lane++) begin
      for (int tap = 0; tap < NumTaps; tap++) begin
        if (tap == int'(TAP_P)) begin
          tap_index = s4_prompt_q[lane];
        end else begin
          tap_hi4 = s4_tap_hi_q[lane][(tap<int'(TAP_P))?tap : tap-1];
          tap_index = s4_prompt_q[lane] + tap_hi4
              + PosIntW'(s4_tap_carry_q[lane][(tap < int'(TAP_P)) ? tap : tap-1]);
        end

        // Taps that reach across the switch use the boundary chips
        chip4 = chips4[tap_index];
        if (slots[s4_tag_q].switched && (tap < int'(TAP_P)) && !s4_new_q[lane]
            && (tap_index == PosIntW'(wrap_off4))) begin
          chip4 = slots[s4_tag_q].old_next;
        end
        if (slots[s4_tag_q].switched && (tap > int'(TAP_P)) && s4_new_q[lane]
            && (tap_index == PosIntW'(wrap_off4) - 1'b1)) begin
          chip4 = slots[s4_tag_q].new_prev;
        end
        replica4[lane][tap] = chip4 ^ ((s4_new_q[lane] ? sw_boc4 : boc4) & s4_half_q[lane][tap]);
      end
      past_wrap4[lane] = wrap4 && (s4_prompt_q[lane] >= wrap_off4);
    end

    // A start the prompt had passed before the burst still sets the latch's
    // period, but its dump belonged to the previous burst
    dump_side4 = consts[s4_tag_q].dump_armed ? past_wrap4 : '0;

    latch_prompt4 = s4_prompt_q[s4_lane_q];
    latch_next_chip4 = latch_prompt4 - wrap_off4;
    if (past_wrap4[s4_lane_q]) begin
      latch_chip4   = ChipW'(latch_next_chip4);
      latch_period4 = consts[s4_tag_q].period_next;
    end else begin
      latch_chip4   = slots[s4_tag_q].chip + ChipW'(latch_prompt4);
      latch_period4 = slots[s4_tag_q].period;
    end
  end

  logic                                     s5_valid_q;
  logic                                     s5_first_q;
  logic                                     s5_last_q;
  logic                                     s5_tag_q;
  logic [     GroupBitsW-1:0]               s5_samples_q;
  logic [SamplesPerCycle-1:0][WipeBinW-1:0] s5_wipe_q;
  logic [SamplesPerCycle-1:0][ NumTaps-1:0] s5_replica_q;
  logic [SamplesPerCycle-1:0]               s5_dump_side_q;
  logic                                     s5_latch_q;
  logic [          LaneW-1:0]               s5_lane_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid_q) begin
      s5_first_q <= s4_first_q;
      s5_last_q <= s4_last_q;
      s5_tag_q <= s4_tag_q;
      s5_samples_q <= s4_samples_q;
      s5_wipe_q <= s4_wipe_q;
      s5_replica_q <= replica4;
      s5_dump_side_q <= dump_side4;
      s5_latch_q <= s4_latch_q;
      s5_lane_q <= s4_lane_q;
    end
  end

  // Latch state, written as the latch group passes stages 3 to 5. The cycle
  // count takes its 32-bit add in stage 5, after the slot select of stage 4,
  // and is read in stage 7.
  logic [     CycleW-1:0] s5_latch_cycles_q;
  logic [CycleDeltaW-1:0] s5_latch_delta_q;

  always_ff @(posedge clk) begin
    if (s4_valid_q && s4_latch_q) begin
      s5_latch_cycles_q <= slots[s4_tag_q].car_cycles;
      s5_latch_delta_q  <= s4_latch_delta_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q && s3_latch_q) begin
      latch_parts[s3_tag_q].car_phase <= s3_latch_phase_q;
      latch_parts[s3_tag_q].code_frac <= s3_code_q[s3_lane_q];
    end
    if (s4_valid_q && s4_latch_q) begin
      latch_parts[s4_tag_q].chip   <= latch_chip4;
      latch_parts[s4_tag_q].period <= latch_period4;
    end
    if (s5_valid_q && s5_latch_q) begin
      latch_parts[s5_tag_q].car_cycles <= s5_latch_cycles_q
          + {{(CycleW - CycleDeltaW) {s5_latch_delta_q[CycleDeltaW-1]}}, s5_latch_delta_q};
    end
  end

  assign s5_valid = s5_valid_q;
  assign s5_first = s5_first_q;
  assign s5_last = s5_last_q;
  assign s5_tag = s5_tag_q;
  assign s5_samples = s5_samples_q;
  assign s5_wipe = s5_wipe_q;
  assign s5_replica = s5_replica_q;
  assign s5_dump_side = s5_dump_side_q;
  assign s5_latch = s5_latch_q;
  assign s5_lane = s5_lane_q;

endmodule

// Per-burst constants of the correlator engine, two stages after a slot fills
//
// We form the multiples of the carrier and code words, the tap offsets and the
// end-of-burst phases as 32-bit low words, and add the short high parts from
// their carries in the second stage. A switching burst also gets the new
// bank's taps and, at a chip-rate change, the second code word's offsets.
module lfg_corr_setup
  import lfg_pkg::*;
  import lfg_corr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot that was just filled
    input logic                     in_valid,
    input logic                     in_tag,
    input logic     [    FreqW-1:0] car_fw,
    input logic     [    FreqW-1:0] code_fw,
    input logic     [ SpacingW-1:0] spacing,
    input logic     [   CycleW-1:0] car_cycles,
    input logic     [   PhaseW-1:0] car_phase,
    input logic     [CodeFracW-1:0] code_frac,
    input logic     [  PeriodW-1:0] period,
    input logic     [   EpochW-1:0] next_epoch,
    input logic                     latch,
    input logic     [    LaneW-1:0] latch_lane,
    input logic                     wrap,
    input logic     [  WinOffW-1:0] wrap_off,
    input logic     [    FreqW-1:0] sw_code_fw,
    input logic     [ SpacingW-1:0] sw_spacing,
    input mix_sel_t                 mix_sel,

    // Constants for that slot, one cycle after the first stage
    output logic         out_valid,
    output logic         out_tag,
    output burst_const_t out_const
);

  localparam int unsigned NcoW = 32;
  localparam int unsigned BurstShift = SampleInBlockW;
  localparam int unsigned EndHighW = BurstShift;

  // First stage: j times the carrier and code words for j = 0 to 7, each from
  // shifts and one add
  logic      [          NcoW-1:0] rate_x3;
  logic      [          NcoW-1:0] rate_x5;
  logic      [          NcoW-1:0] rate_x7;
  logic                           rate_c3;
  logic                           rate_c5;
  logic                           rate_c7;
  logic      [          NcoW-1:0] sw_neg_one;
  logic      [          NcoW-1:0] sw_neg_two;
  logic      [          NcoW-1:0] car_x3;
  logic      [          NcoW-1:0] car_x5;
  logic      [          NcoW-1:0] car_x7;
  logic                           car_c3;
  logic                           car_c5;
  logic                           car_c7;
  logic      [          NcoW-1:0] code_x3;
  logic      [          NcoW-1:0] code_x5;
  logic      [          NcoW-1:0] code_x7;
  logic                           code_c3;
  logic                           code_c5;
  logic                           code_c7;
  logic      [          NcoW-1:0] delay_one;
  logic      [          NcoW-1:0] delay_two;
  logic      [          NcoW-1:0] neg_one;
  logic      [          NcoW-1:0] neg_two;
  logic      [          NcoW-1:0] end_phase;
  logic                           end_carry;
  logic      [        CycleW-1:0] end_high;
  logic      [          NcoW-1:0] end_frac;
  logic                           frac_below_word;
  multiple_t [    NumFactors-1:0] code_table;
  multiple_t [    NumFactors-1:0] rate_table;
  multiple_t [NumMixProducts-1:0] mix_old;
  multiple_t [NumMixProducts-1:0] mix_new;
  multiple_t                      join_old;
  multiple_t                      join_new;

  always_comb begin
    {car_c3, car_x3} = split_add(car_fw << 1, car_fw, 1'b0);
    {car_c5, car_x5} = split_add(car_fw << 2, car_fw, 1'b0);
    {car_c7, car_x7} = split_add(car_fw << 3, ~car_fw, 1'b1);

    {code_c3, code_x3} = split_add(code_fw << 1, code_fw, 1'b0);
    {code_c5, code_x5} = split_add(code_fw << 2, code_fw, 1'b0);
    {code_c7, code_x7} = split_add(code_fw << 3, ~code_fw, 1'b1);

    delay_one = {spacing, 16'b0};
    delay_two = {spacing[SpacingW-2:0], 17'b0};
    neg_one = NcoW'(0) - delay_one;
    neg_two = NcoW'(0) - delay_two;

    {end_carry, end_phase} = split_add(car_phase, car_fw << BurstShift, 1'b0);
    end_high = {{(CycleW - EndHighW) {car_fw[NcoW-1]}}, car_fw[NcoW-1-:EndHighW]};
    end_frac = AddW'(split_add(code_frac, code_fw << BurstShift, 1'b0));

    // P(-1) lies in window chip 1 instead of 2 when the fraction is below the code word
    frac_below_word = (code_frac < code_fw);

    {rate_c3, rate_x3} = split_add(sw_code_fw << 1, sw_code_fw, 1'b0);
    {rate_c5, rate_x5} = split_add(sw_code_fw << 2, sw_code_fw, 1'b0);
    {rate_c7, rate_x7} = split_add(sw_code_fw << 3, ~sw_code_fw, 1'b1);
    sw_neg_one = NcoW'(0) - {sw_spacing, 16'b0};
    sw_neg_two = NcoW'(0) - {sw_spacing[SpacingW-2:0], 17'b0};

    // Chip-rate change products. Each lane offset is the sum of a multiple of
    // each word, added in the second stage. We pick the multiples after the
    // adds above, with factors that the switch lane decoded at accept, so the
    // select lines have the adds' time to settle and no select sits in front
    // of a carry chain.
    code_table = multiple_table(code_fw, code_x3, code_x5, code_x7, {code_c7, code_c5, code_c3});
    rate_table = multiple_table(sw_code_fw, rate_x3, rate_x5, rate_x7, {rate_c7, rate_c5, rate_c3});
    for (int lane = 0; lane < NumMixProducts; lane++) begin
      mix_old[lane] = multiple_pick(mix_sel.mix_old[lane], code_table);
      mix_new[lane] = multiple_pick(mix_sel.mix_new[lane], rate_table);
    end
    join_old = multiple_pick(mix_sel.join_old, code_table);
    join_new = multiple_pick(mix_sel.join_new, rate_table);
  end

  logic                           s1_valid_q;
  logic                           s1_tag_q;
  logic      [          NcoW-1:0] s1_car_fw_q;
  logic      [          NcoW-1:0] s1_code_fw_q;
  logic      [          NcoW-1:0] s1_car_x3_q;
  logic      [          NcoW-1:0] s1_car_x5_q;
  logic      [          NcoW-1:0] s1_car_x7_q;
  logic      [               2:0] s1_car_carry_q;
  logic      [          NcoW-1:0] s1_code_x3_q;
  logic      [          NcoW-1:0] s1_code_x5_q;
  logic      [          NcoW-1:0] s1_code_x7_q;
  logic      [               2:0] s1_code_carry_q;
  logic      [      SpacingW-1:0] s1_spacing_q;
  logic      [          NcoW-1:0] s1_neg_one_q;
  logic      [          NcoW-1:0] s1_neg_two_q;
  logic      [        CycleW-1:0] s1_cycles_step_q;
  logic      [        PhaseW-1:0] s1_end_phase_q;
  logic                           s1_end_carry_q;
  logic      [     CodeFracW-1:0] s1_end_frac_q;
  logic      [       PeriodW-1:0] s1_period_next_q;
  logic      [        EpochW-1:0] s1_epoch_next_q;
  logic      [         LaneW-1:0] s1_lane_q;
  logic                           s1_wrap_q;
  logic      [       WinOffW-1:0] s1_wrap_off_q;
  logic                           s1_frac_below_q;
  logic      [          NcoW-1:0] s1_rate_fw_q;
  logic      [          NcoW-1:0] s1_rate_x3_q;
  logic      [          NcoW-1:0] s1_rate_x5_q;
  logic      [          NcoW-1:0] s1_rate_x7_q;
  logic      [               2:0] s1_rate_carry_q;
  logic      [      SpacingW-1:0] s1_sw_spacing_q;
  logic      [          NcoW-1:0] s1_sw_neg_one_q;
  logic      [          NcoW-1:0] s1_sw_neg_two_q;
  multiple_t [NumMixProducts-1:0] s1_mix_old_q;
  multiple_t [NumMixProducts-1:0] s1_mix_new_q;
  multiple_t                      s1_join_old_q;
  multiple_t                      s1_join_new_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_tag_q <= in_tag;
      s1_car_fw_q <= car_fw;
      s1_code_fw_q <= code_fw;
      s1_car_x3_q <= car_x3;
      s1_car_x5_q <= car_x5;
      s1_car_x7_q <= car_x7;
      s1_car_carry_q <= {car_c7, car_c5, car_c3};
      s1_code_x3_q <= code_x3;
      s1_code_x5_q <= code_x5;
      s1_code_x7_q <= code_x7;
      s1_code_carry_q <= {code_c7, code_c5, code_c3};
      s1_spacing_q <= spacing;
      s1_neg_one_q <= neg_one;
      s1_neg_two_q <= neg_two;
      s1_cycles_step_q <= AddW'(split_add(car_cycles, end_high, 1'b0));
      s1_end_phase_q <= end_phase;
      s1_end_carry_q <= end_carry;
      s1_end_frac_q <= end_frac;
      s1_period_next_q <= period + PeriodW'(1);
      s1_epoch_next_q <= next_epoch + EpochW'(latch);
      s1_lane_q <= latch_lane;
      s1_wrap_q <= wrap;
      s1_wrap_off_q <= wrap_off;
      s1_frac_below_q <= frac_below_word;
      s1_rate_fw_q <= sw_code_fw;
      s1_rate_x3_q <= rate_x3;
      s1_rate_x5_q <= rate_x5;
      s1_rate_x7_q <= rate_x7;
      s1_rate_carry_q <= {rate_c7, rate_c5, rate_c3};
      s1_sw_spacing_q <= sw_spacing;
      s1_sw_neg_one_q <= sw_neg_one;
      s1_sw_neg_two_q <= sw_neg_two;
      s1_mix_old_q <= mix_old;
      s1_mix_new_q <= mix_new;
      s1_join_old_q <= join_old;
      s1_join_new_q <= join_new;
    end
  end

  // Second stage: high parts
  logic [         MulHiW-1:0]             car_sign;
  logic [         MulHiW-1:0]             car_hi4;
  logic [         MulHiW-1:0]             car_hi8;
  logic [         MulHiW-1:0]             car_hi3;
  logic [         MulHiW-1:0]             code_hi2;
  logic [         MulHiW-1:0]             code_hi4;
  logic [         MulHiW-1:0]             code_hi8;
  logic [         MulHiW-1:0]             code_hi3;
  logic [SamplesPerCycle-1:0][MulHiW-1:0] car_hi;
  logic                                   spacing_top;
  logic                                   sw_spacing_top;
  logic [SamplesPerCycle-1:0][  NcoW-1:0] rate_lo_tab;
  logic [SamplesPerCycle-1:0][MulHiW-1:0] rate_hi_tab;
  logic [        PosIntW-1:0]             prior_int;

  always_comb begin
    car_sign = {MulHiW{s1_car_fw_q[NcoW-1]}};
    car_hi4 = {s1_car_fw_q[NcoW-1], s1_car_fw_q[NcoW-1], s1_car_fw_q[NcoW-2]};
    car_hi8 = s1_car_fw_q[NcoW-1-:MulHiW];
    car_hi3 = car_sign + car_sign + MulHiW'(s1_car_carry_q[0]);

    code_hi2 = MulHiW'(s1_code_fw_q[NcoW-1]);
    code_hi4 = MulHiW'(s1_code_fw_q[NcoW-1-:2]);
    code_hi8 = s1_code_fw_q[NcoW-1-:MulHiW];
    code_hi3 = code_hi2 + MulHiW'(s1_code_carry_q[0]);

    out_const.car_lo[0] = '0;
    out_const.car_lo[1] = s1_car_fw_q;
    out_const.car_lo[2] = s1_car_fw_q << 1;
    out_const.car_lo[3] = s1_car_x3_q;
    out_const.car_lo[4] = s1_car_fw_q << 2;
    out_const.car_lo[5] = s1_car_x5_q;
    out_const.car_lo[6] = s1_car_x3_q << 1;
    out_const.car_lo[7] = s1_car_x7_q;
    car_hi[0] = '0;
    car_hi[1] = car_sign;
    car_hi[2] = car_sign;
    car_hi[3] = car_hi3;
    car_hi[4] = car_hi4;
    car_hi[5] = car_hi4 + car_sign + MulHiW'(s1_car_carry_q[1]);
    car_hi[6] = {car_hi3[MulHiW-2:0], s1_car_x3_q[NcoW-1]};
    car_hi[7] = car_hi8 + ~car_sign + MulHiW'(s1_car_carry_q[2]);
    out_const.latch_car_lo = out_const.car_lo[s1_lane_q];
    out_const.latch_car_hi = car_hi[s1_lane_q];

    out_const.code_lo[0] = '0;
    out_const.code_lo[1] = s1_code_fw_q;
    out_const.code_lo[2] = s1_code_fw_q << 1;
    out_const.code_lo[3] = s1_code_x3_q;
    out_const.code_lo[4] = s1_code_fw_q << 2;
    out_const.code_lo[5] = s1_code_x5_q;
    out_const.code_lo[6] = s1_code_x3_q << 1;
    out_const.code_lo[7] = s1_code_x7_q;
    out_const.code_hi[0] = '0;
    out_const.code_hi[1] = '0;
    out_const.code_hi[2] = code_hi2;
    out_const.code_hi[3] = code_hi3;
    out_const.code_hi[4] = code_hi4;
    out_const.code_hi[5] = code_hi4 + MulHiW'(s1_code_carry_q[1]);
    out_const.code_hi[6] = {code_hi3[MulHiW-2:0], s1_code_x3_q[NcoW-1]};
    out_const.code_hi[7] = code_hi8 + {MulHiW{1'b1}} + MulHiW'(s1_code_carry_q[2]);

    // Offsets +2d, +d, -d, -2d. The negative ones borrow from the chip
    // index unless the fraction is zero.
    spacing_top = s1_spacing_q[SpacingW-1];
    out_const.tap_lo[OffVeryEarly] = {s1_spacing_q[SpacingW-2:0], 17'b0};
    out_const.tap_lo[OffEarly] = {s1_spacing_q, 16'b0};
    out_const.tap_lo[OffLate] = s1_neg_one_q;
    out_const.tap_lo[OffVeryLate] = s1_neg_two_q;
    out_const.tap_hi[OffVeryEarly] = PosIntW'(spacing_top);
    out_const.tap_hi[OffEarly] = '0;
    out_const.tap_hi[OffLate] = (s1_spacing_q == '0) ? '0 : '1;
    out_const.tap_hi[OffVeryLate] = ~PosIntW'(spacing_top)
        + PosIntW'(s1_spacing_q[SpacingW-2:0] == '0);

    out_const.end_phase = s1_end_phase_q;
    out_const.end_cycles = s1_cycles_step_q + CycleW'(s1_end_carry_q);
    out_const.end_frac = s1_end_frac_q;
    out_const.period_next = s1_period_next_q;
    out_const.epoch_next = s1_epoch_next_q;

    // New bank's taps
    sw_spacing_top = s1_sw_spacing_q[SpacingW-1];
    out_const.sw_tap_lo[OffVeryEarly] = {s1_sw_spacing_q[SpacingW-2:0], 17'b0};
    out_const.sw_tap_lo[OffEarly] = {s1_sw_spacing_q, 16'b0};
    out_const.sw_tap_lo[OffLate] = s1_sw_neg_one_q;
    out_const.sw_tap_lo[OffVeryLate] = s1_sw_neg_two_q;
    out_const.sw_tap_hi[OffVeryEarly] = PosIntW'(sw_spacing_top);
    out_const.sw_tap_hi[OffEarly] = '0;
    out_const.sw_tap_hi[OffLate] = (s1_sw_spacing_q == '0) ? '0 : '1;
    out_const.sw_tap_hi[OffVeryLate] = ~PosIntW'(sw_spacing_top)
        + PosIntW'(s1_sw_spacing_q[SpacingW-2:0] == '0);

    // Chip-rate change: multiples of the second word, the lane offsets of the
    // group that holds the switch sample and the step out of that group
    word_multiples(s1_rate_fw_q, s1_rate_x3_q, s1_rate_x5_q, s1_rate_x7_q, s1_rate_carry_q,
                   rate_lo_tab, rate_hi_tab);
    out_const.rate_lo = rate_lo_tab;
    out_const.rate_hi = rate_hi_tab;
    out_const.mix_lo[0] = '0;
    out_const.mix_hi[0] = '0;
    out_const.mix_carry[0] = 1'b0;
    for (int lane = 1; lane < SamplesPerCycle; lane++) begin
      {out_const.mix_carry[lane], out_const.mix_lo[lane]} =
          split_add(s1_mix_old_q[lane-1].lo, s1_mix_new_q[lane-1].lo, 1'b0);
      out_const.mix_hi[lane] = s1_mix_old_q[lane-1].hi_part + s1_mix_new_q[lane-1].hi_part
          + MulHiW'(s1_mix_old_q[lane-1].carry) + MulHiW'(s1_mix_new_q[lane-1].carry);
    end
    {out_const.join_carry, out_const.join_lo} = split_add(s1_join_old_q.lo, s1_join_new_q.lo, 1'b0);
    out_const.join_hi = s1_join_old_q.hi_part + s1_join_new_q.hi_part
        + MulHiW'(s1_join_old_q.carry) + MulHiW'(s1_join_new_q.carry);

    // Chip index of P(-1), and a start at or behind it was dumped by the previous burst
    prior_int = PromptStart - PosIntW'(s1_frac_below_q);
    out_const.dump_armed = s1_wrap_q && (PosIntW'(s1_wrap_off_q) > prior_int);
  end

  assign out_valid = s1_valid_q;
  assign out_tag   = s1_tag_q;

endmodule

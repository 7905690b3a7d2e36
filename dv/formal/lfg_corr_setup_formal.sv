// Proof harness: per-burst constants of the correlator engine that depend on the bank
module lfg_corr_setup_formal
  import lfg_pkg::*;
  import lfg_corr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_in,
    input logic                 in_valid,
    input logic                 in_tag,
    input logic [    FreqW-1:0] car_fw,
    input logic [    FreqW-1:0] code_fw,
    input logic [ SpacingW-1:0] spacing,
    input logic [   CycleW-1:0] car_cycles,
    input logic [   PhaseW-1:0] car_phase,
    input logic [CodeFracW-1:0] code_frac,
    input logic [  PeriodW-1:0] period,
    input logic [   EpochW-1:0] next_epoch,
    input logic                 latch,
    input logic [    LaneW-1:0] latch_lane,
    input logic                 wrap,
    input logic [  WinOffW-1:0] wrap_off,
    input logic [    FreqW-1:0] sw_code_fw,
    input logic [ SpacingW-1:0] sw_spacing,
    input logic [    LaneW-1:0] switch_lane,

    // The other value of each bank's fields, for the copies below
    input logic [   FreqW-1:0] other_code_fw,
    input logic [SpacingW-1:0] other_spacing,
    input logic [   FreqW-1:0] other_sw_code_fw,
    input logic [SpacingW-1:0] other_sw_spacing
);

  localparam int unsigned Lanes = SamplesPerCycle;
  localparam int unsigned PosW = PosIntW + CodeFracW;
  localparam int unsigned MultipleW = MulHiW + CodeFracW;

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q && rst_in;

  logic         out_valid;
  logic         out_tag;
  burst_const_t out_const;

  lfg_corr_setup u_setup (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_tag    (in_tag),
      .car_fw    (car_fw),
      .code_fw   (code_fw),
      .spacing   (spacing),
      .car_cycles(car_cycles),
      .car_phase (car_phase),
      .code_frac (code_frac),
      .period    (period),
      .next_epoch(next_epoch),
      .latch     (latch),
      .latch_lane(latch_lane),
      .wrap      (wrap),
      .wrap_off  (wrap_off),
      .sw_code_fw(sw_code_fw),
      .sw_spacing(sw_spacing),
      .mix_sel   (mix_select(switch_lane)),
      .out_valid (out_valid),
      .out_tag   (out_tag),
      .out_const (out_const)
  );

  // Two more copies, one with the old bank's code word and spacing changed
  // and one with the new bank's. A constant of one bank must not move when
  // only the other bank's fields do.
  logic         old_moved_valid;
  logic         old_moved_tag;
  burst_const_t old_moved;
  logic         new_moved_valid;
  logic         new_moved_tag;
  burst_const_t new_moved;

  lfg_corr_setup u_old_moved (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_tag    (in_tag),
      .car_fw    (car_fw),
      .code_fw   (other_code_fw),
      .spacing   (other_spacing),
      .car_cycles(car_cycles),
      .car_phase (car_phase),
      .code_frac (code_frac),
      .period    (period),
      .next_epoch(next_epoch),
      .latch     (latch),
      .latch_lane(latch_lane),
      .wrap      (wrap),
      .wrap_off  (wrap_off),
      .sw_code_fw(sw_code_fw),
      .sw_spacing(sw_spacing),
      .mix_sel   (mix_select(switch_lane)),
      .out_valid (old_moved_valid),
      .out_tag   (old_moved_tag),
      .out_const (old_moved)
  );

  lfg_corr_setup u_new_moved (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_tag    (in_tag),
      .car_fw    (car_fw),
      .code_fw   (code_fw),
      .spacing   (spacing),
      .car_cycles(car_cycles),
      .car_phase (car_phase),
      .code_frac (code_frac),
      .period    (period),
      .next_epoch(next_epoch),
      .latch     (latch),
      .latch_lane(latch_lane),
      .wrap      (wrap),
      .wrap_off  (wrap_off),
      .sw_code_fw(other_sw_code_fw),
      .sw_spacing(other_sw_spacing),
      .mix_sel   (mix_select(switch_lane)),
      .out_valid (new_moved_valid),
      .out_tag   (new_moved_tag),
      .out_const (new_moved)
  );

  // Inputs of the burst in the setup stage
  logic                 valid_q;
  logic                 tag_q;
  logic [    FreqW-1:0] word_q;
  logic [    FreqW-1:0] sw_word_q;
  logic [ SpacingW-1:0] spacing_q;
  logic [ SpacingW-1:0] sw_spacing_q;
  logic [CodeFracW-1:0] frac_q;
  logic                 wrap_q;
  logic [  WinOffW-1:0] wrap_off_q;
  logic [    LaneW-1:0] lane_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
    if (in_valid) begin
      tag_q        <= in_tag;
      word_q       <= code_fw;
      sw_word_q    <= sw_code_fw;
      spacing_q    <= spacing;
      sw_spacing_q <= sw_spacing;
      frac_q       <= code_frac;
      wrap_q       <= wrap;
      wrap_off_q   <= wrap_off;
      lane_q       <= switch_lane;
    end
  end

  // Tap offsets k x d x 2^16 for k = +2, +1, -1, -2, as a chip index and fraction
  function automatic logic [NumOffsets-1:0][PosW-1:0] taps(input logic [SpacingW-1:0] d);
    logic signed [PosW-1:0] step;
    step = $signed({{(PosW - SpacingW - 16) {1'b0}}, d, 16'b0});
    taps[OffVeryEarly] = step + step;
    taps[OffEarly] = step;
    taps[OffLate] = -step;
    taps[OffVeryLate] = -(step + step);
  endfunction

  // Offset of lane 1: the old word, or the new one when the switch lane is 0
  logic [MultipleW:0] old_step;
  logic [MultipleW:0] new_step;
  logic [MultipleW:0] mix_step;

  assign old_step = (MultipleW + 1)'(word_q);
  assign new_step = (MultipleW + 1)'(sw_word_q);
  assign mix_step = (lane_q == '0) ? new_step : old_step;

  // P(-1) lies before the period start, so this burst makes its dump
  logic [PosW:0] prior;
  logic          armed;

  assign prior = (PosW + 1)'(WindowLead) << CodeFracW;
  assign armed = wrap_q && ((prior + (PosW + 1)'(frac_q) - (PosW + 1)'(word_q))
                            < ((PosW + 1)'(wrap_off_q) << CodeFracW));

  logic [NumOffsets-1:0][PosW-1:0] tap_ref;
  logic [NumOffsets-1:0][PosW-1:0] sw_tap_ref;

  assign tap_ref    = taps(spacing_q);
  assign sw_tap_ref = taps(sw_spacing_q);

  // The switch proof takes these constants as free values, so each is
  // checked here against the descriptor field it must come from
  always_comb begin
    if (rst_n) begin
      assert (out_valid == valid_q);
      if (valid_q) begin
        assert (out_tag == tag_q);
        assert (out_const.dump_armed == armed);
        for (int off = 0; off < NumOffsets; off++) begin
          assert ({out_const.tap_hi[off], out_const.tap_lo[off]} == tap_ref[off]);
          assert ({out_const.sw_tap_hi[off], out_const.sw_tap_lo[off]} == sw_tap_ref[off]);
        end
        // Old bank's offsets and taps, and the dump flag, from the old
        // bank's fields only, the new bank's from its own only. Lanes up to
        // the switch lane of the mixed group move at the old word alone.
        assert (new_moved.code_lo == out_const.code_lo);
        assert (new_moved.code_hi == out_const.code_hi);
        assert (new_moved.tap_lo == out_const.tap_lo);
        assert (new_moved.tap_hi == out_const.tap_hi);
        assert (new_moved.dump_armed == out_const.dump_armed);
        assert (old_moved.rate_lo == out_const.rate_lo);
        assert (old_moved.rate_hi == out_const.rate_hi);
        assert (old_moved.sw_tap_lo == out_const.sw_tap_lo);
        assert (old_moved.sw_tap_hi == out_const.sw_tap_hi);
        for (int lane = 0; lane < Lanes; lane++) begin
          if (LaneW'(lane) <= lane_q) begin
            assert (new_moved.mix_lo[lane] == out_const.mix_lo[lane]);
            assert (new_moved.mix_hi[lane] == out_const.mix_hi[lane]);
            assert (new_moved.mix_carry[lane] == out_const.mix_carry[lane]);
          end
        end

        // Lane 1 by value
        assert ({out_const.code_hi[1], out_const.code_lo[1]} == MultipleW'(old_step));
        assert ({out_const.rate_hi[1], out_const.rate_lo[1]} == MultipleW'(new_step));
        assert ({{1'b0, out_const.mix_hi[1]} + (MulHiW + 1)'(out_const.mix_carry[1]),
                 out_const.mix_lo[1]} == mix_step);
      end
    end
  end

endmodule

// Aiding from the other band: scaled Doppler centre and phase range
//
// The centre is bits 61:30 of the carrier word times its ratio. The phase is
// the scaled phase plus the offset, less half the count, reduced modulo 2L.
module lfg_acq_aid
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 start,
    input logic [    FreqW-1:0] other_word,
    input logic [HalfChipW-1:0] other_phase,
    input logic [    FreqW-1:0] car_ratio,
    input logic [     RegW-1:0] code_ratio,
    input logic [         15:0] code_offset,
    input logic [HalfChipW-1:0] count,
    input logic [HalfChipW-1:0] two_len,

    output logic                 done,
    output logic [    FreqW-1:0] centre,
    output logic [HalfChipW-1:0] first
);

  localparam int unsigned HalfW = 16;
  localparam int unsigned PartW = 2 * HalfW + 2;
  localparam int unsigned WordW32 = 32;
  localparam int unsigned ReduceSteps = 22;
  localparam int unsigned StepW = $clog2(ReduceSteps + 1);
  localparam int unsigned LiftShift = 6;

  typedef enum logic [3:0] {
    AID_IDLE,
    AID_SELECT,
    AID_MUL,
    AID_JOIN,
    AID_SHIFT,
    AID_ADD_LOW,
    AID_ADD_HIGH,
    AID_CENTRE,
    AID_OFFSET,
    AID_SETTLE,
    AID_LIFT,
    AID_TRY,
    AID_REDUCE
  } aid_state_e;

  aid_state_e                        state_q;
  logic                              second_q;
  logic        [                1:0] part_q;
  logic signed [          PartW-1:0] product_q;
  logic        [        WordW32-1:0] sum_low_q;
  logic        [        WordW32-1:0] sum_high_q;
  logic                              carry_q;
  logic signed [        WordW32-1:0] value_q;
  logic signed [        WordW32-1:0] offset_sum_q;
  logic signed [        WordW32-1:0] difference_q;
  logic signed [        WordW32-1:0] lifted_q;
  logic        [          StepW-1:0] step_q;
  logic        [          FreqW-1:0] centre_q;
  logic        [      HalfChipW-1:0] first_q;
  logic                              done_q;
  logic signed [            HalfW:0] half_a;
  logic signed [            HalfW:0] half_a_q;
  logic        [          HalfW-1:0] half_b_q;
  logic        [      2*WordW32-1:0] addend_q;
  logic        [WordW32+HalfChipW:0] divisor_q;
  logic signed [          HalfW+9:0] low_part_q;
  logic signed [          HalfW+9:0] high_part_q;
  logic        [        WordW32-1:0] trial_q;
  logic                              take_q;
  logic        [          HalfW-1:0] half_b;
  logic signed [      2*WordW32-1:0] addend;
  logic        [          WordW32:0] low_sum;
  logic        [WordW32+HalfChipW:0] trial_divisor;
  logic        [          WordW32:0] trial;

  // Partial products. The 32x32 product is summed from its four 16x16 partial
  // products in turn, each made of two 17x9 products and added as two 32-bit
  // halves. Part p takes half p[0] of a and half p[1] of b.
  always_comb begin
    logic [FreqW-1:0] a;
    a = second_q ? FreqW'(other_phase) : other_word;
    if (part_q[0]) begin
      half_a = second_q ? {1'b0, a[31:16]} : {a[31], a[31:16]};
    end else begin
      half_a = {1'b0, a[15:0]};
    end
    half_b = part_q[1] ? (second_q ? code_ratio[31:16] : car_ratio[31:16])
        : (second_q ? code_ratio[15:0] : car_ratio[15:0]);
    addend = (2 * WordW32)'(product_q) <<< (HalfW * (int'(part_q[0]) + int'(part_q[1])));
    low_sum = {1'b0, sum_low_q} + {1'b0, addend_q[WordW32-1:0]};
  end

  assign trial_divisor = divisor_q;
  assign trial = {1'b0, value_q[WordW32-1:0]} - trial_divisor[WordW32:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= AID_IDLE;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        AID_IDLE: begin
          if (start) begin
            state_q    <= AID_SELECT;
            second_q   <= 1'b0;
            part_q     <= '0;
            sum_low_q  <= '0;
            sum_high_q <= '0;
          end
        end
        AID_SELECT: begin
          half_a_q <= half_a;
          half_b_q <= half_b[HalfW-1:0];
          state_q  <= AID_MUL;
        end
        AID_MUL: begin
          low_part_q  <= half_a_q * signed'({1'b0, half_b_q[7:0]});
          high_part_q <= half_a_q * signed'({1'b0, half_b_q[15:8]});
          state_q     <= AID_JOIN;
        end
        AID_JOIN: begin
          product_q <= (PartW'(high_part_q) <<< 8) + PartW'(low_part_q);
          state_q   <= AID_SHIFT;
        end
        AID_SHIFT: begin
          addend_q <= addend;
          state_q  <= AID_ADD_LOW;
        end
        AID_ADD_LOW: begin
          sum_low_q <= low_sum[WordW32-1:0];
          carry_q   <= low_sum[WordW32];
          state_q   <= AID_ADD_HIGH;
        end
        AID_ADD_HIGH: begin
          sum_high_q <= sum_high_q + addend_q[2*WordW32-1:WordW32] + WordW32'(carry_q);
          part_q     <= part_q + 1'b1;
          state_q    <= (part_q == 2'd3) ? AID_CENTRE : AID_SELECT;
        end
        AID_CENTRE: begin
          if (!second_q) begin
            centre_q   <= {sum_high_q[29:0], sum_low_q[31:30]};
            second_q   <= 1'b1;
            sum_low_q  <= '0;
            sum_high_q <= '0;
            state_q    <= AID_SELECT;
          end else begin
            state_q <= AID_OFFSET;
          end
        end
        AID_OFFSET: state_q <= AID_SETTLE;
        AID_SETTLE: state_q <= AID_LIFT;
        AID_LIFT: begin
          value_q   <= difference_q[WordW32-1] ? lifted_q : difference_q;
          step_q    <= '0;
          divisor_q <= (WordW32 + HalfChipW + 1)'(two_len) << (ReduceSteps - 1);
          state_q   <= AID_TRY;
        end
        AID_TRY: state_q <= AID_REDUCE;
        AID_REDUCE: begin
          if (take_q) begin
            value_q <= signed'(trial_q);
          end
          step_q    <= step_q + 1'b1;
          divisor_q <= divisor_q >> 1;
          if (step_q == StepW'(ReduceSteps - 1)) begin
            state_q <= AID_IDLE;
            done_q  <= 1'b1;
          end else begin
            state_q <= AID_TRY;
          end
        end
        default: state_q <= AID_IDLE;
      endcase
    end
  end

  // Phase arithmetic. These registers run freely, one add each, and the
  // sequence above waits for them to settle. The scaled phase is below 2^31,
  // so 32 signed bits hold every step, and the reduction tries 2L << k from
  // k = 21 down to 0.
  always_ff @(posedge clk) begin
    offset_sum_q <= signed'({1'b0, sum_high_q[14:0], sum_low_q[31:16]})
        + WordW32'(signed'(code_offset));
    difference_q <= offset_sum_q - WordW32'(count >> 1);
    lifted_q <= difference_q + WordW32'({two_len, {LiftShift{1'b0}}});
    trial_q <= trial[WordW32-1:0];
    take_q <= trial_divisor[WordW32+HalfChipW:WordW32] == '0 && !trial[WordW32];
  end

  always_ff @(posedge clk) begin
    if (state_q == AID_REDUCE && step_q == StepW'(ReduceSteps - 1)) begin
      first_q <= take_q ? HalfChipW'(trial_q) : HalfChipW'(value_q);
    end
  end

  assign done   = done_q;
  assign centre = centre_q;
  assign first  = first_q;

endmodule

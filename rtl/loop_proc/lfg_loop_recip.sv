// Normalized early-minus-late power through a seeded reciprocal
//
// The denominator is scaled into [2^14, 2^15), a 64-entry table gives a
// reciprocal seed and one Newton step refines it, so no divider is needed. The
// numerator takes the same scaling and is multiplied by the refined reciprocal.
module lfg_loop_recip
  import lfg_loop_pkg::*;
  import lfg_loop_tables_pkg::*;
(
    input  logic            clk,
    input  logic [    30:0] num,
    input  logic [    29:0] den,
    output logic [ErrW-1:0] disc
);

  localparam int unsigned MantTop = 14;
  localparam logic signed [32:0] DiscMax = 33'sd32767;

  // Stage 1: scale. Each multiply below is split into byte products and their
  // sum, for ten stages in all.
  logic        [      6:0] den_length;
  logic        [MantTop:0] scaled_den_d;
  logic signed [ ErrW-1:0] scaled_num_d;
  logic        [MantTop:0] scaled_den_q;
  logic signed [ ErrW-1:0] scaled_num_q;
  logic                    zero_q;

  always_comb begin
    den_length = bit_length(64'(den));
    if (den_length > 7'(MantTop + 1)) begin
      scaled_den_d = 15'(den >> (den_length - 7'(MantTop + 1)));
      scaled_num_d = 16'($signed(num) >>> (den_length - 7'(MantTop + 1)));
    end else begin
      scaled_den_d = 15'(den << (7'(MantTop + 1) - den_length));
      scaled_num_d = 16'($signed(num) <<< (7'(MantTop + 1) - den_length));
    end
  end

  always_ff @(posedge clk) begin
    scaled_den_q <= scaled_den_d;
    scaled_num_q <= scaled_num_d;
    zero_q <= (den == '0);
  end

  // Stage 2: seed
  logic        [     15:0] seed_q;
  logic        [MantTop:0] den2_q;
  logic signed [ ErrW-1:0] num2_q;
  logic                    zero2_q;

  always_ff @(posedge clk) begin
    seed_q  <= recip_seed(scaled_den_q[MantTop-1:MantTop-6]);
    den2_q  <= scaled_den_q;
    num2_q  <= scaled_num_q;
    zero2_q <= zero_q;
  end

  // Stage 3: seed times denominator, byte products
  logic        [    22:0] check_low_q;
  logic        [    22:0] check_high_q;
  logic        [    15:0] seed_p_q;
  logic signed [ErrW-1:0] num_p_q;
  logic                   zero_p_q;

  always_ff @(posedge clk) begin
    check_low_q  <= den2_q * seed_q[7:0];
    check_high_q <= den2_q * seed_q[15:8];
    seed_p_q     <= seed_q;
    num_p_q      <= num2_q;
    zero_p_q     <= zero2_q;
  end

  // Stage 4: seed times denominator
  logic        [    30:0] check_q;
  logic        [    15:0] seed3_q;
  logic signed [ErrW-1:0] num3_q;
  logic                   zero3_q;

  always_ff @(posedge clk) begin
    check_q <= 31'(check_low_q) + {check_high_q, 8'd0};
    seed3_q <= seed_p_q;
    num3_q  <= num_p_q;
    zero3_q <= zero_p_q;
  end

  // Stage 5: Newton correction factor
  logic        [    15:0] correction_q;
  logic        [    15:0] seed4_q;
  logic signed [ErrW-1:0] num4_q;
  logic                   zero4_q;
  logic        [    31:0] error_term;

  assign error_term = 32'h8000_0000 - 32'(check_q);

  always_ff @(posedge clk) begin
    correction_q <= 16'(error_term >> 15);
    seed4_q <= seed3_q;
    num4_q <= num3_q;
    zero4_q <= zero3_q;
  end

  // Stage 6: refined reciprocal, byte products
  logic        [    23:0] refined_low_q;
  logic        [    23:0] refined_high_q;
  logic signed [ErrW-1:0] num_r_q;
  logic                   zero_r_q;

  always_ff @(posedge clk) begin
    refined_low_q  <= seed4_q * correction_q[7:0];
    refined_high_q <= seed4_q * correction_q[15:8];
    num_r_q        <= num4_q;
    zero_r_q       <= zero4_q;
  end

  // Stage 7: refined reciprocal
  logic        [    31:0] refined_full;
  logic        [    15:0] refined_q;
  logic signed [ErrW-1:0] num5_q;
  logic                   zero5_q;

  assign refined_full = (32'(refined_low_q) + {refined_high_q, 8'd0}) >> 15;

  always_ff @(posedge clk) begin
    refined_q <= (refined_full > 32'd65535) ? 16'hffff : refined_full[15:0];
    num5_q <= num_r_q;
    zero5_q <= zero_r_q;
  end

  // Stage 8: quotient, byte products
  logic signed [24:0] quotient_low_q;
  logic signed [24:0] quotient_high_q;
  logic               zero_q_q;

  always_ff @(posedge clk) begin
    quotient_low_q <= num5_q * $signed({1'b0, refined_q[7:0]});
    quotient_high_q <= num5_q * $signed({1'b0, refined_q[15:8]});
    zero_q_q <= zero5_q;
  end

  // Stage 9: quotient
  logic signed [32:0] quotient_q;
  logic               zero6_q;

  always_ff @(posedge clk) begin
    quotient_q <= 33'(quotient_low_q) + (33'(quotient_high_q) <<< 8);
    zero6_q <= zero_q_q;
  end

  // Stage 10: scale and clamp
  logic signed [32:0] quotient_scaled;
  assign quotient_scaled = quotient_q >>> 15;

  always_ff @(posedge clk) begin
    if (zero6_q) begin
      disc <= '0;
    end else if (quotient_scaled > DiscMax) begin
      disc <= 16'sd32767;
    end else if (quotient_scaled < -DiscMax) begin
      disc <= -16'sd32767;
    end else begin
      disc <= 16'(quotient_scaled);
    end
  end

endmodule

// Vectoring CORDIC, 16 iterations, angle in cycles times 2^32
//
// The inputs are folded into the right half plane (adding half a cycle in
// four-quadrant mode), shifted so the larger one has its top bit at 28 (the
// amount is found one stage ahead of the shift), and
// rotated onto the x axis one iteration per stage. The magnitude is dropped,
// so the CORDIC gain never needs correcting.
module lfg_loop_cordic
  import lfg_loop_pkg::*;
  import lfg_loop_tables_pkg::*;
(
    input  logic              clk,
    input  logic [AngleW-1:0] x,
    input  logic [AngleW-1:0] y,
    input  logic              four_quadrant,
    output logic [  ErrW-1:0] angle
);

  localparam int unsigned Iterations = 16;
  localparam int unsigned TopBit = 28;

  typedef struct packed {
    logic signed [AngleW-1:0] x;
    logic signed [AngleW-1:0] y;
    logic [AngleW-1:0]        z;
    logic                     zero;
  } vec_t;

  vec_t       fold_q;
  vec_t       scale_q;
  logic       down_q;
  logic [4:0] up_shift_q;
  vec_t       norm_q;
  vec_t       iter_q     [Iterations];

  // Fold into the right half plane
  always_ff @(posedge clk) begin
    if ($signed(x) < 0) begin
      fold_q.x <= -$signed(x);
      fold_q.y <= -$signed(y);
      fold_q.z <= four_quadrant ? 32'h8000_0000 : 32'd0;
    end else begin
      fold_q.x <= $signed(x);
      fold_q.y <= $signed(y);
      fold_q.z <= 32'd0;
    end
    fold_q.zero <= (x == '0) && (y == '0);
  end

  // Normalize
  logic [AngleW-1:0] magnitude_bits;
  logic [       6:0] length;
  logic              down;
  logic [       4:0] up_shift;

  // An input of exactly 2^29 (the FLL dot product of four prompts at -2^14)
  // has its top bit at 29 and is shifted down by one instead.
  always_comb begin
    magnitude_bits = fold_q.x | (fold_q.y ^ {AngleW{fold_q.y[AngleW-1]}});
    length = bit_length(64'(magnitude_bits));
    down = (length > 7'(TopBit + 1));
    up_shift = (length == 0 || down) ? 5'd0 : 5'(TopBit + 1 - length);
  end

  // The shift amount is registered before the shift
  always_ff @(posedge clk) begin
    scale_q <= fold_q;
    down_q <= down;
    up_shift_q <= up_shift;
  end

  always_ff @(posedge clk) begin
    if (down_q) begin
      norm_q.x <= scale_q.x >>> 1;
      norm_q.y <= scale_q.y >>> 1;
    end else begin
      norm_q.x <= scale_q.x <<< up_shift_q;
      norm_q.y <= scale_q.y <<< up_shift_q;
    end
    norm_q.z <= scale_q.z;
    norm_q.zero <= scale_q.zero;
  end

  // Iterations
  for (genvar i = 0; i < Iterations; i++) begin : g_iter
    vec_t step_in;
    if (i == 0) begin : g_first
      assign step_in = norm_q;
    end else begin : g_next
      assign step_in = iter_q[i-1];
    end

    // A zero vector stays zero through the rotations, so only the angle
    // needs holding, which keeps the select off the x and y adds
    logic [AngleW-1:0] turn;
    assign turn = step_in.zero ? '0 : (step_in.y >= 0) ? atan_step(4'(i)) : -atan_step(4'(i));

    // Both directions are added and the sign of y picks one at the end, so
    // its fan-out is buffered while the adds run
    logic signed [AngleW-1:0] x_plus;
    logic signed [AngleW-1:0] x_minus;
    logic signed [AngleW-1:0] y_plus;
    logic signed [AngleW-1:0] y_minus;

    assign x_plus  = step_in.x + (step_in.y >>> i);
    assign x_minus = step_in.x - (step_in.y >>> i);
    assign y_plus  = step_in.y + (step_in.x >>> i);
    assign y_minus = step_in.y - (step_in.x >>> i);

    always_ff @(posedge clk) begin
      iter_q[i].zero <= step_in.zero;
      iter_q[i].z <= step_in.z + turn;
      iter_q[i].x <= step_in.y[AngleW-1] ? x_minus : x_plus;
      iter_q[i].y <= step_in.y[AngleW-1] ? y_plus : y_minus;
    end
  end

  // Angle in 2^-16 cycle
  assign angle = iter_q[Iterations-1].z[AngleW-1-:ErrW];

endmodule

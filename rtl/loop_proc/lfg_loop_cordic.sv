// Vectoring CORDIC, 16 iterations, angle in cycles times 2^32
//
// The inputs are folded into the right half plane, normalized and rotated onto
// the x axis one iteration per stage. The magnitude is dropped, so the CORDIC
// gain never needs correcting.
module lfg_loop_cordic
  import lfg_loop_pkg::*;
  import lfg_loop_tables_pkg::*;
#(
    parameter int unsigned Uses = 1
) (
    input  logic                        clk,
    input  logic [AngleW-1:0]           x,
    input  logic [AngleW-1:0]           y,
    input  logic                        four_quadrant,
    input  logic [  Uses-1:0]           keep,
    output logic [  ErrW-1:0]           angle,
    output logic [  Uses-1:0][ErrW-1:0] kept_angle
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
  logic [1:0] x_down_q   [Iterations];
  logic       y_down_q   [Iterations];

  // Fold into the right half plane, adding half a cycle in four-quadrant mode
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

  // Normalize, the larger input to its top bit at 28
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

  logic signed [AngleW-1:0] norm_x;
  logic signed [AngleW-1:0] norm_y;

  always_comb begin
    if (down_q) begin
      norm_x = scale_q.x >>> 1;
      norm_y = scale_q.y >>> 1;
    end else begin
      norm_x = scale_q.x <<< up_shift_q;
      norm_y = scale_q.y <<< up_shift_q;
    end
  end

  // The sign of y steers 66 selects, so the direction is registered in three
  // more copies that differ from it only for a zero vector. The x halves take
  // two copies that are both set there and the y halves take one copy and
  // the sign, both clear there, so each word still turns one way and a zero
  // vector stays zero. Synthesis keeps all four, each with about a quarter
  // of the load.
  function automatic logic [2:0] directions(input logic negative, input logic zero);
    return {negative ^ zero, negative || zero, negative && !zero};
  endfunction

  always_ff @(posedge clk) begin
    norm_q.x <= norm_x;
    norm_q.y <= norm_y;
    norm_q.z <= scale_q.z;
    norm_q.zero <= scale_q.zero;
    {x_down_q[0], y_down_q[0]} <= directions(norm_y[AngleW-1], scale_q.zero);
  end

  // One rotation of a coordinate, a plus or minus b, added in two halves.
  // The halves of b are inverted by their own copy of the direction
  // (subtract[0] low, [1] high).
  localparam int unsigned HalfW = AngleW / 2;

  function automatic logic [AngleW-1:0] rotate(
      input logic [AngleW-1:0] a, input logic [AngleW-1:0] b, input logic [1:0] subtract);
    logic [AngleW-1:0] operand;
    operand = {b[AngleW-1:HalfW] ^ {HalfW{subtract[1]}}, b[HalfW-1:0] ^ {HalfW{subtract[0]}}};
    return split_add(a, operand, subtract[0]);
  endfunction

  // Iterations. Each stage registers the direction of the next one beside its
  // result.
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

    logic signed [AngleW-1:0] x_next;
    logic signed [AngleW-1:0] y_next;
    logic        [AngleW-1:0] z_next;

    assign z_next = step_in.z + turn;

    assign x_next = rotate(step_in.x, step_in.y >>> i, x_down_q[i]);
    assign y_next = rotate(step_in.y, step_in.x >>> i, ~{step_in.y[AngleW-1], y_down_q[i]});

    always_ff @(posedge clk) begin
      iter_q[i].zero <= step_in.zero;
      iter_q[i].z <= z_next;
      iter_q[i].x <= x_next;
      iter_q[i].y <= y_next;
    end

    if (i + 1 < Iterations) begin : g_direction
      always_ff @(posedge clk) begin
        {x_down_q[i+1], y_down_q[i+1]} <= directions(y_next[AngleW-1], step_in.zero);
      end
    end
  end

  // Angle in 2^-16 cycle, and its copies. One copy goes to each filter term,
  // zero where that term is not used, so no register drives every multiplier.
  logic [Uses-1:0] keep_last;

  lfg_loop_delay #(
      .WIDTH(Uses),
      .DEPTH(CordicLatency - 1)
  ) u_keep_delay (
      .clk(clk),
      .d  (keep),
      .q  (keep_last)
  );

  always_ff @(posedge clk) begin
    for (int u = 0; u < Uses; u++) begin
      kept_angle[u] <= keep_last[u] ? g_iter[Iterations-1].z_next[AngleW-1-:ErrW] : '0;
    end
  end

  assign angle = iter_q[Iterations-1].z[AngleW-1-:ErrW];

endmodule

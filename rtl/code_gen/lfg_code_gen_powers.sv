// Steps the fourteen unit vectors and the seed of one LFSR through eight chips
//
// A register's step is linear, so eight steps are one matrix. We get its
// columns by stepping the unit vectors, two chips a cycle for four cycles, and
// step the seed alongside. Users capture the powers they need as they pass.
module lfg_code_gen_powers
  import lfg_pkg::*;
  import lfg_code_gen_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic         [    LfsrW-1:0] feedback,
    input  logic                         galois,
    input  logic         [    LfsrW-1:0] seed,
    output logic                         busy,
    output logic         [GroupPosW-1:0] power,
    output lfsr_matrix_t                 even_cols,
    output logic         [    LfsrW-1:0] even_seed,
    output lfsr_matrix_t                 odd_cols,
    output logic         [    LfsrW-1:0] odd_seed,
    output lfsr_matrix_t                 jump
);

  localparam int unsigned StepCycleW = $clog2(PowerCycles);

  logic                          busy_q;
  logic         [StepCycleW-1:0] cycle_q;
  logic         [     LfsrW-1:0] feedback_q;
  logic                          galois_q;
  lfsr_matrix_t                  cols_q;
  logic         [     LfsrW-1:0] seed_q;
  lfsr_matrix_t                  cols_odd;
  lfsr_matrix_t                  cols_even_next;
  logic         [     LfsrW-1:0] seed_odd;
  logic         [     LfsrW-1:0] seed_even_next;

  // Two steps a cycle
  always_comb begin
    for (int column = 0; column < LfsrW; column++) begin
      cols_odd[column] = lfsr_step(cols_q[column], feedback_q, galois_q);
      cols_even_next[column] = lfsr_step(cols_odd[column], feedback_q, galois_q);
    end
    seed_odd = lfsr_step(seed_q, feedback_q, galois_q);
    seed_even_next = lfsr_step(seed_odd, feedback_q, galois_q);
  end

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      cycle_q <= '0;
    end else if (start) begin
      busy_q  <= 1'b1;
      cycle_q <= '0;
    end else if (busy_q) begin
      cycle_q <= cycle_q + 1'b1;
      if (cycle_q == StepCycleW'(PowerCycles - 1)) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Lanes
  always_ff @(posedge clk) begin
    if (start) begin
      feedback_q <= feedback;
      galois_q   <= galois;
      seed_q     <= seed;
      for (int column = 0; column < LfsrW; column++) begin
        cols_q[column] <= LfsrW'(1) << column;
      end
    end else if (busy_q) begin
      cols_q <= cols_even_next;
      seed_q <= seed_even_next;
    end
  end

  assign busy      = busy_q;
  assign power     = {cycle_q, 1'b0};
  assign even_cols = cols_q;
  assign even_seed = seed_q;
  assign odd_cols  = cols_odd;
  assign odd_seed  = seed_odd;
  assign jump      = cols_q;

endmodule

// Last primary chip of an LFSR code, for the chip before a bank switch
//
// Chip L - 1 of a period has register count (L - 1) mod R, so its state is the
// seed stepped that many times. Both registers run side by side, and a request
// takes 27 cycles.
module lfg_code_gen_tail
  import lfg_pkg::*;
  import lfg_code_gen_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      start,
    // Only the LFSR fields and the code length are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      done,
    output logic      chip
);

  typedef enum logic [1:0] {
    TAIL_IDLE,
    TAIL_REDUCE,
    TAIL_POWER,
    TAIL_DONE
  } tail_state_e;

  localparam int unsigned ReduceSteps = ChipW - GroupPosW;
  localparam int unsigned ReduceW = ChipW + ReduceSteps;
  localparam int unsigned StepW = $clog2(LfsrW);

  tail_state_e                state_q;
  logic         [  StepW-1:0] step_q;
  logic                       combine_q;
  logic         [  LfsrW-1:0] out_a_q;
  logic         [  LfsrW-1:0] out_b_q;
  logic         [  ChipW-1:0] reset_a_q;
  logic         [  ChipW-1:0] reset_b_q;
  logic         [  ChipW-1:0] rem_a_q;
  logic         [  ChipW-1:0] rem_b_q;
  lfsr_matrix_t               power_a_q;
  lfsr_matrix_t               power_b_q;
  logic         [  LfsrW-1:0] state_a_q;
  logic         [  LfsrW-1:0] state_b_q;
  logic         [ReduceW-1:0] shifted_a;
  logic         [ReduceW-1:0] shifted_b;
  lfsr_matrix_t               square_a;
  lfsr_matrix_t               square_b;

  function automatic lfsr_matrix_t step_matrix(input logic [LfsrW-1:0] feedback,
                                               input logic galois);
    lfsr_matrix_t matrix;
    for (int column = 0; column < LfsrW; column++) begin
      matrix[column] = lfsr_step(LfsrW'(1) << column, feedback, galois);
    end
    return matrix;
  endfunction

  function automatic lfsr_matrix_t matrix_square(input lfsr_matrix_t matrix);
    lfsr_matrix_t result;
    for (int column = 0; column < LfsrW; column++) begin
      result[column] = matrix_apply(matrix, matrix[column]);
    end
    return result;
  endfunction

  // L - 1 is reduced by a restoring loop, one shifted reset length a cycle,
  // while the step matrix is raised to the count by squaring, one bit a cycle
  assign shifted_a = ReduceW'(reset_a_q) << step_q;
  assign shifted_b = ReduceW'(reset_b_q) << step_q;
  assign square_a  = matrix_square(power_a_q);
  assign square_b  = matrix_square(power_b_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= TAIL_IDLE;
    end else begin
      case (state_q)
        TAIL_IDLE: begin
          if (start) begin
            state_q <= TAIL_REDUCE;
          end
        end
        TAIL_REDUCE: begin
          if (step_q == '0) begin
            state_q <= TAIL_POWER;
          end
        end
        TAIL_POWER: begin
          if (step_q == StepW'(LfsrW - 1)) begin
            state_q <= TAIL_DONE;
          end
        end
        default: begin
          state_q <= TAIL_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      TAIL_IDLE: begin
        if (start) begin
          step_q    <= StepW'(ReduceSteps - 1);
          combine_q <= cfg.combine;
          out_a_q   <= cfg.lfsr_a.out_mask;
          out_b_q   <= cfg.lfsr_b.out_mask;
          reset_a_q <= cfg.lfsr_a.reset_len;
          reset_b_q <= cfg.lfsr_b.reset_len;
          rem_a_q   <= cfg.code_len - 1'b1;
          rem_b_q   <= cfg.code_len - 1'b1;
          power_a_q <= step_matrix(cfg.lfsr_a.feedback, cfg.galois_a);
          power_b_q <= step_matrix(cfg.lfsr_b.feedback, cfg.galois_b);
          state_a_q <= cfg.lfsr_a.seed;
          state_b_q <= cfg.lfsr_b.seed;
        end
      end
      TAIL_REDUCE: begin
        if (ReduceW'(rem_a_q) >= shifted_a) begin
          rem_a_q <= rem_a_q - ChipW'(shifted_a);
        end
        if (ReduceW'(rem_b_q) >= shifted_b) begin
          rem_b_q <= rem_b_q - ChipW'(shifted_b);
        end
        step_q <= (step_q == '0) ? '0 : step_q - 1'b1;
      end
      TAIL_POWER: begin
        if (1'(rem_a_q >> step_q)) begin
          state_a_q <= matrix_apply(power_a_q, state_a_q);
        end
        if (1'(rem_b_q >> step_q)) begin
          state_b_q <= matrix_apply(power_b_q, state_b_q);
        end
        power_a_q <= square_a;
        power_b_q <= square_b;
        step_q    <= step_q + 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign done = (state_q == TAIL_DONE);
  assign chip = (^(state_a_q & out_a_q)) ^ (combine_q & (^(state_b_q & out_b_q)));

endmodule

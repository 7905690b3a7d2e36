// Epoch grid and the table of fixed epochs
//
// The grid keeps one epoch fixed ahead of the ring writer. When the writer's
// word covers that epoch's tick the epoch opens, and the next tick is fixed
// from the period then in force, long before the next word arrives. Time lost
// withdraws the fixed epoch, empties the table and stops the grid.
module lfg_meas_epoch
  import lfg_pkg::*;
  import lfg_meas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ring writer
    input logic             time_valid,
    input logic             word_done,
    input logic [TickW-1:0] wr_tick,
    input logic             time_lost,

    // Settings
    input logic                  enable,
    input logic [PeriodIntW-1:0] period_int,
    input logic [     FracW-1:0] period_frac,
    input logic [     TickW-1:0] first_tick,
    input logic                  step_pend,
    input logic [     StepW-1:0] step_ticks,

    // Grid state
    output logic                          reach,
    output logic         [    EpochW-1:0] reach_index,
    output logic         [     TickW-1:0] reach_tick,
    output logic                          pend_valid,
    output logic         [    EpochW-1:0] pend_index,
    output logic         [     TickW-1:0] pend_tick,
    output logic         [    EpochW-1:0] next_index,
    output epoch_entry_t [OpenEpochs-1:0] table_entry,
    output logic                          enable_clear,
    output logic                          arm_refused,
    output logic                          lost_stop,
    output logic                          step_taken,

    // Newly fixed epoch
    output logic              fix_valid,
    output logic [EpochW-1:0] fix_index,
    output logic [ TickW-1:0] fix_tick
);

  typedef enum logic [3:0] {
    GRID_IDLE      = 4'd0,
    GRID_FIX_LOW   = 4'd1,
    GRID_FIX_MID   = 4'd2,
    GRID_FIX_HIGH  = 4'd3,
    GRID_PASS_LOW  = 4'd4,
    GRID_PASS_HIGH = 4'd5,
    GRID_ARM_LOW   = 4'd6,
    GRID_ARM_HIGH  = 4'd7,
    GRID_LEAD_LOW  = 4'd8,
    GRID_LEAD_HIGH = 4'd9
  } grid_state_e;

  localparam int unsigned PassLowW = 32 - WordTickW;

  grid_state_e                   state_q;
  logic                          pend_q;
  logic         [    EpochW-1:0] pend_index_q;
  logic         [    FixedW-1:0] pend_fixed_q;
  logic         [     TickW-1:0] pass_tick_q;
  logic         [    EpochW-1:0] next_index_q;
  epoch_entry_t [OpenEpochs-1:0] table_q;

  // Working registers of the add sequence, whose adds are 32 bits at most
  logic         [    FixedW-1:0] work_q;
  logic         [PeriodIntW-1:0] step_int_q;
  logic         [     FracW-1:0] step_frac_q;
  logic         [     TickW-1:0] writer_q;
  logic                          carry_q;
  logic         [          31:0] diff_low_q;
  logic         [ TickHighW-1:0] diff_high_q;
  logic                          enable_clear_q;
  logic                          arm_refused_q;
  logic                          lost_stop_q;
  logic                          step_taken_q;
  logic                          fix_q;

  logic                          arm_start;
  logic         [          32:0] low_q;
  logic         [          32:0] mid_q;
  logic         [          32:0] mid_up_q;
  logic         [ TickHighW-1:0] sum_high;
  logic         [    PassLowW:0] pass_low;
  logic         [          32:0] arm_low;
  logic         [ TickHighW-1:0] arm_high;
  logic                          lead_borrow;
  logic         [ TickHighW-1:0] lead_high;
  logic         [PeriodIntW-1:0] stepped_int;

  assign reach = word_done && pend_q && (wr_tick == pass_tick_q) && !time_lost;
  assign arm_start = (state_q == GRID_IDLE) && !pend_q && enable && time_valid && word_done &&
      !time_lost;

  // A phase step lengthens or shortens one interval; the range check on
  // the register keeps the sum positive and below 2^26
  assign stepped_int = period_int + {{(PeriodIntW - StepW) {step_ticks[StepW-1]}}, step_ticks};

  // Fixed-point step. The low and middle words are summed in parallel from
  // registers every cycle, the middle one with either carry, which keeps
  // synthesis from sharing one adder behind a state mux.
  always_ff @(posedge clk) begin
    low_q    <= {1'b0, work_q[31:0]} + {1'b0, step_frac_q};
    mid_q    <= {1'b0, work_q[63:32]} + 33'(step_int_q);
    mid_up_q <= {1'b0, work_q[63:32]} + 33'(step_int_q) + 33'd1;
  end

  assign sum_high = work_q[FixedW-1:64] + TickHighW'(carry_q);

  // Tick of the first word after the epoch's word
  assign pass_low = {1'b0, work_q[FracW+WordTickW+:PassLowW]} + 1'b1;

  // Arm lead: first - writer, then minus the period. An arm checks that the
  // first tick lies at least one period ahead of the writer.
  assign arm_low = {1'b0, first_tick[31:0]} - {1'b0, writer_q[31:0]};
  assign arm_high = first_tick[TickW-1:32] - writer_q[TickW-1:32] - TickHighW'(carry_q);
  assign lead_borrow = (diff_low_q < 32'(step_int_q));
  assign lead_high = diff_high_q - TickHighW'(carry_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= GRID_IDLE;
      pend_q         <= 1'b0;
      next_index_q   <= '0;
      table_q        <= '0;
      carry_q        <= 1'b0;
      enable_clear_q <= 1'b0;
      arm_refused_q  <= 1'b0;
      lost_stop_q    <= 1'b0;
      step_taken_q   <= 1'b0;
      fix_q          <= 1'b0;
    end else begin
      enable_clear_q <= 1'b0;
      arm_refused_q  <= 1'b0;
      lost_stop_q    <= 1'b0;
      step_taken_q   <= 1'b0;
      fix_q          <= 1'b0;
      if (time_lost) begin
        // The fixed epoch's index goes to the next arm
        state_q        <= GRID_IDLE;
        pend_q         <= 1'b0;
        table_q        <= '0;
        enable_clear_q <= 1'b1;
        lost_stop_q    <= 1'b1;
        if (pend_q) begin
          next_index_q <= pend_index_q;
        end
      end else begin
        unique case (state_q)
          GRID_IDLE: begin
            if (reach) begin
              pend_q <= 1'b0;
              if (enable) begin
                state_q      <= GRID_FIX_LOW;
                step_taken_q <= step_pend;
              end
            end else if (arm_start) begin
              state_q <= GRID_ARM_LOW;
            end
          end
          GRID_FIX_LOW:  state_q <= GRID_FIX_MID;
          GRID_FIX_MID: begin
            carry_q <= low_q[32] ? mid_up_q[32] : mid_q[32];
            state_q <= GRID_FIX_HIGH;
          end
          GRID_FIX_HIGH: state_q <= GRID_PASS_LOW;
          GRID_PASS_LOW: begin
            carry_q <= pass_low[PassLowW];
            state_q <= GRID_PASS_HIGH;
          end
          GRID_PASS_HIGH: begin
            state_q <= GRID_IDLE;
            pend_q <= 1'b1;
            fix_q <= 1'b1;
            next_index_q <= next_index_q + 1'b1;
            table_q <= {
              table_q[OpenEpochs-2:0], epoch_entry_t'{1'b1, next_index_q, work_q[FixedW-1:FracW]}
            };
          end
          GRID_ARM_LOW: begin
            carry_q <= arm_low[32];
            state_q <= GRID_ARM_HIGH;
          end
          GRID_ARM_HIGH: state_q <= GRID_LEAD_LOW;
          GRID_LEAD_LOW: begin
            carry_q <= lead_borrow;
            state_q <= GRID_LEAD_HIGH;
          end
          GRID_LEAD_HIGH: begin
            if (diff_high_q[TickHighW-1] || lead_high[TickHighW-1]) begin
              state_q        <= GRID_IDLE;
              enable_clear_q <= 1'b1;
              arm_refused_q  <= 1'b1;
            end else begin
              state_q <= GRID_PASS_LOW;
            end
          end
          default:       state_q <= GRID_IDLE;
        endcase
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk) begin
    unique case (state_q)
      GRID_IDLE: begin
        if (reach) begin
          work_q      <= pend_fixed_q;
          step_int_q  <= step_pend ? stepped_int : period_int;
          step_frac_q <= period_frac;
        end else if (arm_start) begin
          work_q     <= {first_tick, FracW'(0)};
          step_int_q <= period_int;
          writer_q   <= wr_tick;
        end
      end
      GRID_FIX_MID: begin
        work_q[31:0]  <= low_q[31:0];
        work_q[63:32] <= low_q[32] ? mid_up_q[31:0] : mid_q[31:0];
      end
      GRID_FIX_HIGH: work_q[FixedW-1:64] <= sum_high;
      GRID_PASS_LOW: pass_tick_q[31:0] <= {pass_low[PassLowW-1:0], WordTickW'(0)};
      GRID_PASS_HIGH: begin
        pass_tick_q[TickW-1:32] <= work_q[FixedW-1:64] + TickHighW'(carry_q);
        pend_fixed_q <= work_q;
        pend_index_q <= next_index_q;
      end
      GRID_ARM_LOW: diff_low_q <= arm_low[31:0];
      GRID_ARM_HIGH: diff_high_q <= arm_high;
      default: ;
    endcase
  end

  assign reach_index  = pend_index_q;
  assign reach_tick   = pend_fixed_q[FixedW-1:FracW];
  assign pend_valid   = pend_q;
  assign pend_index   = pend_index_q;
  assign pend_tick    = pend_fixed_q[FixedW-1:FracW];
  assign next_index   = next_index_q;
  assign table_entry  = table_q;
  assign enable_clear = enable_clear_q;
  assign arm_refused  = arm_refused_q;
  assign lost_stop    = lost_stop_q;
  assign step_taken   = step_taken_q;
  assign fix_valid    = fix_q;
  assign fix_index    = pend_index_q;
  assign fix_tick     = pend_fixed_q[FixedW-1:FracW];

endmodule

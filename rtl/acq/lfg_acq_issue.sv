// Issue of preload, sample and drain operations to the correlator array
//
// Each pass preloads AcqLanes half chips of replica, then runs N coherent
// intervals of one decimated sample per cycle, each followed by a drain of
// all rows. The last drain of a pass goes one row every eight cycles, the
// selector's pace, and the next pass's preload runs beside it.
module lfg_acq_issue
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 start,
    input logic [     BinW-1:0] bin_count,
    input logic [    PassW-1:0] passes,
    input logic [  NoncohW-1:0] noncoh,
    input logic [DecCountW-1:0] interval,

    input  logic                sample_valid,
    input  logic [2*QuantW-1:0] sample,
    output logic                sample_pop,
    input  logic                code_valid,
    input  logic                code_neg,
    output logic                code_pop,

    output lane_op_t op,
    output logic     busy
);

  localparam int unsigned PreW = LaneW + 1;
  localparam int unsigned GapW = $clog2(RowLanes);
  localparam logic [PreW-1:0] PreloadLen = PreW'(AcqLanes);
  localparam logic [RowW-1:0] LastRow = RowW'(LaneRows - 1);

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_PRELOAD,
    ISSUE_SAMPLE,
    ISSUE_DRAIN
  } issue_state_e;

  issue_state_e                 state_q;
  logic         [     BinW-1:0] bin_q;
  logic         [    PassW-1:0] pass_q;
  logic         [  NoncohW-1:0] interval_q;
  logic         [DecCountW-1:0] sample_q;
  logic         [     RowW-1:0] row_q;
  logic         [     GapW-1:0] gap_q;
  logic         [     PreW-1:0] pre_q;
  logic                         final_drain;
  logic                         more_passes;
  logic                         drain_now;
  logic                         preload_now;
  logic                         sample_now;

  assign final_drain = interval_q == noncoh - 1'b1;
  assign more_passes = !((pass_q == passes - 1'b1) && (bin_q == bin_count - 1'b1));
  assign drain_now = (state_q == ISSUE_DRAIN) && (!final_drain || gap_q == '0);
  assign preload_now = code_valid && (pre_q != PreloadLen) && ((state_q == ISSUE_PRELOAD)
      || ((state_q == ISSUE_DRAIN) && final_drain && more_passes));
  assign sample_now = (state_q == ISSUE_SAMPLE) && sample_valid && code_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ISSUE_IDLE;
    end else begin
      unique case (state_q)
        ISSUE_IDLE: begin
          if (start) begin
            state_q    <= ISSUE_PRELOAD;
            bin_q      <= '0;
            pass_q     <= '0;
            interval_q <= '0;
            pre_q      <= '0;
          end
        end
        ISSUE_PRELOAD: begin
          if (pre_q == PreloadLen) begin
            state_q  <= ISSUE_SAMPLE;
            sample_q <= '0;
            pre_q    <= '0;
          end
        end
        ISSUE_SAMPLE: begin
          if (sample_now) begin
            sample_q <= sample_q + 1'b1;
            if (sample_q == interval - 1'b1) begin
              state_q <= ISSUE_DRAIN;
              row_q   <= '0;
              gap_q   <= '0;
            end
          end
        end
        ISSUE_DRAIN: begin
          gap_q <= gap_q + 1'b1;
          if (drain_now) begin
            row_q <= row_q + 1'b1;
            if (row_q == LastRow) begin
              if (!final_drain) begin
                state_q    <= ISSUE_SAMPLE;
                sample_q   <= '0;
                interval_q <= interval_q + 1'b1;
              end else begin
                interval_q <= '0;
                state_q    <= more_passes ? ISSUE_PRELOAD : ISSUE_IDLE;
                if (pass_q == passes - 1'b1) begin
                  pass_q <= '0;
                  bin_q  <= bin_q + 1'b1;
                end else begin
                  pass_q <= pass_q + 1'b1;
                end
              end
            end
          end
        end
        default: state_q <= ISSUE_IDLE;
      endcase
      if (preload_now) begin
        pre_q <= pre_q + 1'b1;
      end
    end
  end

  always_comb begin
    op             = '0;
    op.acc_en      = sample_now;
    op.first       = sample_q == '0;
    op.sample_i    = sample[QuantW-1:0];
    op.sample_q    = sample[2*QuantW-1:QuantW];
    op.shift_en    = sample_now || preload_now;
    op.code_in     = code_neg;
    op.drain_en    = drain_now;
    op.drain_first = interval_q == '0;
    op.drain_final = final_drain;
  end

  assign sample_pop = sample_now;
  assign code_pop   = sample_now || preload_now;
  assign busy       = state_q != ISSUE_IDLE;

endmodule

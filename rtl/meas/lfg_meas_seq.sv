// Start and restore sequencer
//
// One request runs at a time from the restore slot. The scheduler stamps it
// with B_eff, and the carrier and code states are moved from the source tick
// to the first sample of B_eff with one shared sequential multiplier. The
// code generator seeks the new code base, the loop processor restarts the
// channel's loops, and the context write and release hand the channel back.
// A failure after a good stamp still releases the channel so it never stays
// held.
module lfg_meas_seq
  import lfg_pkg::*;
  import lfg_meas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request from the registers
    input logic               cmd_valid,
    input logic   [ChanW-1:0] cmd_chan,
    input logic               cmd_restore,
    input image_t             image,

    // Grid view for the next epoch of a start
    input logic              pend_valid,
    input logic [EpochW-1:0] pend_index,
    input logic [ TickW-1:0] pend_tick,
    input logic [EpochW-1:0] next_index,
    input logic              time_lost,

    input logic [NumChannels-1:0] bank_active,

    lfg_ctx_if.seq       ctx,
    lfg_seek_if.seq      seek,
    lfg_loop_init_if.seq init,

    output logic        busy,
    output seq_result_t result,
    output logic        done_pulse,
    output logic        fail_pulse
);

  typedef enum logic [4:0] {
    SEQ_IDLE       = 5'd0,
    SEQ_STAMP      = 5'd1,
    SEQ_SPAN_LOW   = 5'd2,
    SEQ_SPAN_HIGH  = 5'd3,
    SEQ_EPOCH_LOW  = 5'd4,
    SEQ_EPOCH_HIGH = 5'd5,
    SEQ_READ       = 5'd6,
    SEQ_CAR_MUL    = 5'd7,
    SEQ_CAR_LOW    = 5'd8,
    SEQ_CAR_HIGH   = 5'd9,
    SEQ_CODE_MUL   = 5'd10,
    SEQ_CODE_LOW   = 5'd11,
    SEQ_CODE_MID   = 5'd12,
    SEQ_CODE_HIGH  = 5'd13,
    SEQ_SEEK       = 5'd14,
    SEQ_SEEK_WAIT  = 5'd15,
    SEQ_INIT       = 5'd16,
    SEQ_WRITE      = 5'd17,
    SEQ_RELEASE    = 5'd18,
    SEQ_FINISH     = 5'd19
  } seq_state_e;

  seq_state_e                  state_q;
  logic        [    ChanW-1:0] chan_q;
  logic                        restore_q;
  logic                        lost_q;
  seq_cause_e                  cause_q;
  logic        [   BlockW-1:0] stamp_q;
  logic                        pend_valid_q;
  logic        [   EpochW-1:0] pend_index_q;
  logic        [    TickW-1:0] pend_tick_q;
  logic        [   EpochW-1:0] next_index_q;
  logic        [   EpochW-1:0] next_epoch_q;
  logic        [ ElapsedW-1:0] span_q;
  logic                        borrow_q;
  logic        [         31:0] car_high_q;
  logic        [   PhaseW-1:0] car_phase_q;
  logic        [   CycleW-1:0] car_cycles_q;
  logic        [CodeFracW-1:0] code_frac_q;
  logic        [ AdvanceW-1:0] advance_q;
  code_state_t                 base_q;
  logic                        seek_bank_q;
  seq_result_t                 result_q;
  logic                        done_q;
  logic                        fail_q;

  logic        [    TickW-1:0] t_src;
  logic        [    TickW-1:0] first_sample;
  logic        [         32:0] span_low;
  logic        [TickHighW-1:0] span_high;
  logic                        late_borrow;
  logic        [TickHighW-1:0] late_high;
  logic                        mul_start;
  logic                        mul_busy_q;
  logic        [    MulBW-1:0] mul_b;
  logic                        mul_done;
  // The elapsed span is below 2^40, so the top byte of the product is zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ ProductW-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [         32:0] car_low_sum;
  logic        [         31:0] car_high_sum;
  logic        [         32:0] code_low_sum;
  logic        [         32:0] code_mid_sum;

  assign t_src = {image[ImgTsrcHi][TickHighW-1:0], image[ImgTsrcLo]};
  assign first_sample = {stamp_q, SampleInBlockW'(0)};

  // Elapsed ticks from the source to B_eff
  assign span_low = {1'b0, first_sample[31:0]} - {1'b0, t_src[31:0]};
  assign span_high = first_sample[TickW-1:32] - t_src[TickW-1:32] - TickHighW'(borrow_q);

  // Fixed epoch against the first sample
  assign late_borrow = (pend_tick_q[31:0] < first_sample[31:0]);
  assign late_high = pend_tick_q[TickW-1:32] - first_sample[TickW-1:32] - TickHighW'(borrow_q);

  // Carrier: the signed word subtracts D * 2^32 from the unsigned product
  assign car_low_sum = {1'b0, image[ImgCarPhase]} + {1'b0, product[31:0]};
  assign car_high_sum = image[ImgCarCycles] + car_high_q + 32'(borrow_q);

  // Code fraction and whole chips
  assign code_low_sum = {1'b0, image[ImgCodeFrac]} + {1'b0, product[31:0]};
  assign code_mid_sum = {1'b0, product[63:32]} + 33'(borrow_q);

  assign mul_start = (state_q == SEQ_CAR_MUL || state_q == SEQ_CODE_MUL) && !mul_busy_q;
  assign mul_b = (state_q == SEQ_CAR_MUL) ? image[ImgCarFw] : image[ImgCodeFw];

  lfg_meas_mul u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      (span_q),
      .b      (mul_b),
      .done   (mul_done),
      .product(product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mul_busy_q <= 1'b0;
    end else begin
      mul_busy_q <= (mul_busy_q || mul_start) && !mul_done;
    end
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= SEQ_IDLE;
      lost_q   <= 1'b0;
      cause_q  <= CAUSE_NONE;
      borrow_q <= 1'b0;
      result_q <= '0;
      done_q   <= 1'b0;
      fail_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      fail_q <= 1'b0;
      if (time_lost && state_q != SEQ_IDLE) begin
        lost_q <= 1'b1;
      end
      unique case (state_q)
        SEQ_IDLE: begin
          if (cmd_valid) begin
            state_q <= SEQ_STAMP;
            lost_q  <= 1'b0;
            cause_q <= CAUSE_NONE;
          end
        end
        SEQ_STAMP: begin
          if (ctx.stamp_ack) begin
            if (ctx.stamp_err) begin
              cause_q <= CAUSE_STAMP;
              state_q <= SEQ_FINISH;
            end else begin
              borrow_q <= 1'b0;
              state_q  <= SEQ_SPAN_LOW;
            end
          end
        end
        SEQ_SPAN_LOW: begin
          borrow_q <= span_low[32];
          state_q  <= SEQ_SPAN_HIGH;
        end
        SEQ_SPAN_HIGH: begin
          borrow_q <= 1'b0;
          if (span_high[TickHighW-1:ElapsedMaxW-32] != '0) begin
            cause_q <= CAUSE_RANGE;
            state_q <= SEQ_RELEASE;
          end else if (restore_q) begin
            state_q <= SEQ_READ;
          end else begin
            state_q <= SEQ_EPOCH_LOW;
          end
        end
        SEQ_EPOCH_LOW: begin
          borrow_q <= late_borrow;
          state_q  <= SEQ_EPOCH_HIGH;
        end
        SEQ_EPOCH_HIGH: state_q <= SEQ_CAR_MUL;
        SEQ_READ: begin
          if (ctx.rd_valid) begin
            state_q <= SEQ_CAR_MUL;
          end
        end
        SEQ_CAR_MUL: begin
          if (mul_done) begin
            state_q <= SEQ_CAR_LOW;
          end
        end
        SEQ_CAR_LOW: begin
          borrow_q <= car_low_sum[32];
          state_q  <= SEQ_CAR_HIGH;
        end
        SEQ_CAR_HIGH:   state_q <= SEQ_CODE_MUL;
        SEQ_CODE_MUL: begin
          if (mul_done) begin
            state_q <= SEQ_CODE_LOW;
          end
        end
        SEQ_CODE_LOW: begin
          borrow_q <= code_low_sum[32];
          state_q  <= SEQ_CODE_MID;
        end
        SEQ_CODE_MID: begin
          borrow_q <= code_mid_sum[32];
          state_q  <= SEQ_CODE_HIGH;
        end
        SEQ_CODE_HIGH:  state_q <= SEQ_SEEK;
        SEQ_SEEK: begin
          if (seek.req_ready) begin
            state_q <= SEQ_SEEK_WAIT;
          end
        end
        SEQ_SEEK_WAIT: begin
          if (seek.rsp_valid) begin
            if (seek.rsp_err) begin
              cause_q <= CAUSE_SEEK;
              state_q <= SEQ_RELEASE;
            end else begin
              state_q <= SEQ_INIT;
            end
          end
        end
        SEQ_INIT: begin
          if (init.ack) begin
            state_q <= SEQ_WRITE;
          end
        end
        SEQ_WRITE: begin
          if (ctx.wr_ack) begin
            state_q <= SEQ_RELEASE;
          end
        end
        SEQ_RELEASE:    state_q <= SEQ_FINISH;
        SEQ_FINISH: begin
          state_q <= SEQ_IDLE;
          result_q.failed <= (cause_q != CAUSE_NONE) || lost_q || time_lost;
          if (cause_q == CAUSE_NONE && (lost_q || time_lost)) begin
            result_q.cause <= CAUSE_TIME;
          end else begin
            result_q.cause <= cause_q;
          end
          result_q.kind       <= restore_q;
          result_q.chan       <= chan_q;
          result_q.stamp      <= stamp_q;
          result_q.next_epoch <= next_epoch_q;
          if ((cause_q != CAUSE_NONE) || lost_q || time_lost) begin
            fail_q <= 1'b1;
          end else begin
            done_q <= 1'b1;
          end
        end
        default:        state_q <= SEQ_IDLE;
      endcase
    end
  end

  // Working registers
  always_ff @(posedge clk) begin
    unique case (state_q)
      SEQ_IDLE: begin
        if (cmd_valid) begin
          chan_q    <= cmd_chan;
          restore_q <= cmd_restore;
          stamp_q   <= '0;
        end
      end
      SEQ_STAMP: begin
        if (ctx.stamp_ack && !ctx.stamp_err) begin
          stamp_q      <= ctx.stamp_block;
          pend_valid_q <= pend_valid;
          pend_index_q <= pend_index;
          pend_tick_q  <= pend_tick;
          next_index_q <= next_index;
        end
      end
      SEQ_SPAN_LOW: span_q[31:0] <= span_low[31:0];
      SEQ_SPAN_HIGH: span_q[ElapsedW-1:32] <= span_high;
      SEQ_EPOCH_HIGH: begin
        if (pend_valid_q && !late_high[TickHighW-1]) begin
          next_epoch_q <= pend_index_q;
        end else begin
          next_epoch_q <= next_index_q;
        end
      end
      SEQ_READ: begin
        if (ctx.rd_valid) begin
          next_epoch_q <= ctx.rd_state.next_epoch;
        end
      end
      SEQ_CAR_MUL: begin
        if (mul_done) begin
          car_high_q <= image[ImgCarFw][MulBW-1] ? product[63:32] - span_q[31:0] : product[63:32];
        end
      end
      SEQ_CAR_LOW: car_phase_q <= car_low_sum[31:0];
      SEQ_CAR_HIGH: car_cycles_q <= car_high_sum;
      SEQ_CODE_LOW: code_frac_q <= code_low_sum[31:0];
      SEQ_CODE_MID: advance_q[31:0] <= code_mid_sum[31:0];
      SEQ_CODE_HIGH: begin
        advance_q[AdvanceW-1:32] <= product[ProductW-9-:AdvanceW-32] + (AdvanceW - 32)'(borrow_q);
        for (int chan = 0; chan < NumChannels; chan++) begin
          if (chan_q == ChanW'(chan)) begin
            seek_bank_q <= restore_q ? bank_active[chan] : !bank_active[chan];
          end
        end
      end
      SEQ_SEEK_WAIT: begin
        if (seek.rsp_valid) begin
          base_q <= seek.rsp_base;
        end
      end
      default: ;
    endcase
  end

  // Scheduler
  assign ctx.stamp_req = (state_q == SEQ_STAMP);
  assign ctx.stamp_kind = restore_q ? STAMP_RESTORE : STAMP_START;
  assign ctx.stamp_chan = chan_q;
  assign ctx.rd_req = (state_q == SEQ_READ);
  assign ctx.rd_chan = chan_q;
  assign ctx.wr_req = (state_q == SEQ_WRITE);
  assign ctx.wr_chan = chan_q;
  assign ctx.wr_start = !restore_q;
  assign ctx.wr_state = '{
          car_cycles: car_cycles_q,
          car_phase: car_phase_q,
          code_frac: code_frac_q,
          code: base_q,
          acc: '0,
          next_epoch: next_epoch_q,
          partial: 1'b1
      };
  assign ctx.wr_words = '{car_fw: image[ImgCarFw], code_fw: image[ImgCodeFw]};
  assign ctx.release_req = (state_q == SEQ_RELEASE);
  assign ctx.release_chan = chan_q;

  // Code generator
  assign seek.req_valid = (state_q == SEQ_SEEK);
  assign seek.chan = chan_q;
  assign seek.bank = seek_bank_q;
  assign seek.chip = image[ImgChip][ChipW-1:0];
  assign seek.sec = image[ImgSec][SecIdxW-1:0];
  assign seek.period = image[ImgPeriod];
  assign seek.advance = advance_q;

  // Loop processor
  assign init.req = (state_q == SEQ_INIT);
  assign init.chan = chan_q;
  assign init.words = '{car_fw: image[ImgCarFw], code_fw: image[ImgCodeFw]};

  assign busy = (state_q != SEQ_IDLE);
  assign result = result_q;
  assign done_pulse = done_q;
  assign fail_pulse = fail_q;

endmodule

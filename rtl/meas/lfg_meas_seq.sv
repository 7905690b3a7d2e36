// Snapshot and restore sequencer
//
// One request from the queue is served at a time. Starts, restores, handovers
// and rollbacks propagate a state image to the first sample of their block,
// seek the code, restart the loops and write the context. Snapshots read the
// parked channel's state and write the image into a guard slot or the ring.
module lfg_meas_seq
  import lfg_pkg::*;
  import lfg_meas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue head
    input  logic     head_valid,
    input  seq_req_t head,
    output logic     take,

    // Image sources
    input image_t          slot_image,
    input handover_image_t ho_image,

    // Grid view for the next epoch of a start
    input logic              pend_valid,
    input logic [EpochW-1:0] pend_index,
    input logic [ TickW-1:0] pend_tick,
    input logic [EpochW-1:0] next_index,
    input logic              time_lost,

    input logic [NumChannels-1:0] bank_active,

    lfg_ctx_if.seq        ctx,
    lfg_seek_if.seq       seek,
    lfg_loop_init_if.seq  init,
    lfg_loop_image_if.seq loop_image,

    // Guard slot RAM
    output logic                     ram_req,
    output logic                     ram_we,
    output logic [GuardRamAddrW-1:0] ram_addr,
    output logic [     AxiDataW-1:0] ram_wdata,
    input  logic [     AxiDataW-1:0] ram_rdata,
    input  logic                     ram_ready,

    // Snapshot ring, offered one unit that is never waited on
    output logic                  unit_valid,
    output logic [UnitBeatsW-1:0] unit_beats,
    input  logic                  unit_ready,
    input  logic                  unit_accept,
    output logic                  beat_valid,
    input  logic                  beat_ready,
    output logic [  AxiDataW-1:0] beat_data,
    output logic                  beat_last,

    // SEQ_CMD results
    output seq_result_t result,
    output logic        done_pulse,
    output logic        fail_pulse,
    output logic        cmd_finish,

    // Handover results
    output logic       ho_done,
    output logic       ho_err,
    output logic [2:0] ho_cause,

    // Reconfiguration results
    output logic                   rcfg_done,
    output rseq_kind_e             rcfg_done_kind,
    output logic       [ChanW-1:0] rcfg_done_chan,
    output logic                   rcfg_done_err
);

  // The seek answers the base two chips behind the prompt it is given, so a
  // prompt four chips on from the base gives the state two chips on
  localparam logic [AdvanceW-1:0] PromptAdvance = AdvanceW'(2 * WindowLead);
  localparam logic [ImageBeatW-1:0] LastImageBeat = ImageBeatW'(ImageBeats - 1);
  localparam logic [SnapBeatW-1:0] LastSnapBeat = SnapBeatW'(SnapBeats - 1);
  localparam int unsigned BankPadW = 2 ** ChanW;

  typedef enum logic [4:0] {
    SEQ_IDLE        = 5'd0,
    SEQ_LOAD        = 5'd1,
    SEQ_SLOT_READ   = 5'd2,
    SEQ_STAMP       = 5'd3,
    SEQ_SPAN_LOW    = 5'd4,
    SEQ_SPAN_HIGH   = 5'd5,
    SEQ_EPOCH_LOW   = 5'd6,
    SEQ_EPOCH_HIGH  = 5'd7,
    SEQ_READ        = 5'd8,
    SEQ_CAR_MUL     = 5'd9,
    SEQ_CAR_LOW     = 5'd10,
    SEQ_CAR_HIGH    = 5'd11,
    SEQ_CODE_MUL    = 5'd12,
    SEQ_CODE_LOW    = 5'd13,
    SEQ_CODE_MID    = 5'd14,
    SEQ_CODE_HIGH   = 5'd15,
    SEQ_SEEK        = 5'd16,
    SEQ_SEEK_WAIT   = 5'd17,
    SEQ_INIT        = 5'd18,
    SEQ_WRITE       = 5'd19,
    SEQ_SNAP_READ   = 5'd20,
    SEQ_SNAP_IMAGE  = 5'd21,
    SEQ_RELEASE     = 5'd22,
    SEQ_PROMPT      = 5'd23,
    SEQ_PROMPT_WAIT = 5'd24,
    SEQ_SLOT_WRITE  = 5'd25,
    SEQ_OFFER       = 5'd26,
    SEQ_SEND        = 5'd27,
    SEQ_FINISH      = 5'd28
  } seq_state_e;

  seq_state_e                    state_q;
  // The block of a request goes straight to the stamp register
  /* verilator lint_off UNUSEDSIGNAL */
  seq_req_t                      req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          lost_q;
  seq_cause_e                    cause_q;
  logic                          snapped_q;
  logic         [    BlockW-1:0] stamp_q;
  logic                          pend_valid_q;
  logic         [    EpochW-1:0] pend_index_q;
  logic         [     TickW-1:0] pend_tick_q;
  logic         [    EpochW-1:0] next_index_q;
  logic         [    EpochW-1:0] next_epoch_q;
  logic         [  ElapsedW-1:0] span_q;
  logic                          borrow_q;
  logic         [          31:0] car_high_q;
  logic         [    PhaseW-1:0] car_phase_q;
  logic         [    CycleW-1:0] car_cycles_q;
  logic         [ CodeFracW-1:0] code_frac_q;
  logic         [  AdvanceW-1:0] advance_q;
  code_state_t                   base_q;
  logic                          seek_bank_q;
  chan_status_t                  status_q;
  image_t                        work_q;
  logic         [ SnapBeatW-1:0] beat_q;
  logic                          capture_q;
  logic         [ImageBeatW-1:0] capture_beat_q;
  seq_result_t                   result_q;
  logic                          done_q;
  logic                          fail_q;
  logic                          cmd_finish_q;
  logic                          ho_done_q;
  logic                          ho_err_q;
  logic         [           2:0] ho_cause_q;
  logic                          rcfg_done_q;
  rseq_kind_e                    rcfg_done_kind_q;
  logic         [     ChanW-1:0] rcfg_done_chan_q;
  logic                          rcfg_done_err_q;

  logic                          is_cmd;
  logic                          is_start;
  logic                          is_snap;
  logic                          keeps_epoch;
  logic                          releases;
  logic                          failed;
  logic         [     TickW-1:0] t_src;
  logic         [     TickW-1:0] first_sample;
  logic         [          32:0] span_low;
  logic         [ TickHighW-1:0] span_high;
  logic                          late_borrow;
  logic         [ TickHighW-1:0] late_high;
  logic                          mul_start;
  logic                          mul_busy_q;
  logic         [     MulBW-1:0] mul_b;
  logic                          mul_done;
  // The elapsed span is below 2^40, so the top byte of the product is zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [  ProductW-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [          32:0] car_low_q;
  logic         [          31:0] car_sum_q;
  logic         [          31:0] car_sum_up_q;
  logic         [  BankPadW-1:0] bank_padded;
  logic                          chan_bank;
  logic         [          32:0] code_low_q;
  logic         [          32:0] code_mid_q;
  logic                          slot_issue;
  logic                          slot_write;
  snap_header_t                  header;
  logic         [ImageBeatW-1:0] send_beat;
  image_t                        ho_words;

  assign is_cmd = (req_q.kind == REQ_START || req_q.kind == REQ_RESTORE);
  assign is_start = (req_q.kind == REQ_START || req_q.kind == REQ_HANDOVER);
  assign is_snap = (req_q.kind == REQ_SOFT_SNAP || req_q.kind == REQ_GUARD_SNAP);
  assign keeps_epoch = (req_q.kind == REQ_RESTORE || req_q.kind == REQ_ROLLBACK);
  // A software snapshot keeps its hold until the loop image is read, so the
  // channel's next events cannot reach the loop processor ahead of the read
  assign releases = is_cmd || req_q.kind == REQ_HANDOVER || req_q.kind == REQ_SOFT_SNAP;
  assign failed = (cause_q != CAUSE_NONE) || lost_q || time_lost;

  assign t_src = {work_q[ImgTsrcHi][TickHighW-1:0], work_q[ImgTsrcLo]};
  assign first_sample = {stamp_q, SampleInBlockW'(0)};

  // Elapsed ticks from the source to the block
  assign span_low = {1'b0, first_sample[31:0]} - {1'b0, t_src[31:0]};
  assign span_high = first_sample[TickW-1:32] - t_src[TickW-1:32] - TickHighW'(borrow_q);

  // Fixed epoch against the first sample
  assign late_borrow = (pend_tick_q[31:0] < first_sample[31:0]);
  assign late_high = pend_tick_q[TickW-1:32] - first_sample[TickW-1:32] - TickHighW'(borrow_q);

  // One sequential multiplier serves every propagation. The propagation sums
  // are registered every cycle, each from registers only,
  // and the steps below take them a cycle after their operands settle. This
  // keeps synthesis from sharing one adder between steps behind a state mux.
  always_ff @(posedge clk) begin
    // Carrier: the signed word subtracts D * 2^32 from the unsigned product
    car_low_q    <= {1'b0, work_q[ImgCarPhase]} + {1'b0, product[31:0]};
    car_high_q   <= work_q[ImgCarFw][MulBW-1] ? product[63:32] - span_q[31:0] : product[63:32];
    car_sum_q    <= work_q[ImgCarCycles] + car_high_q;
    car_sum_up_q <= work_q[ImgCarCycles] + car_high_q + 1'b1;

    // Code fraction and whole chips
    code_low_q   <= {1'b0, work_q[ImgCodeFrac]} + {1'b0, product[31:0]};
    code_mid_q   <= {1'b0, product[63:32]} + 33'(code_low_q[32]);
  end

  assign mul_start = (state_q == SEQ_CAR_MUL || state_q == SEQ_CODE_MUL) && !mul_busy_q;
  assign mul_b = (state_q == SEQ_CAR_MUL) ? work_q[ImgCarFw] : work_q[ImgCodeFw];

  // Active bank of the request's channel, through a mux tree on the index
  assign bank_padded = BankPadW'(bank_active);
  assign chan_bank = bank_padded[req_q.chan];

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

  // Handover start image in the restore slot layout
  always_comb begin
    ho_words              = '0;
    ho_words[ImgTsrcLo]   = ho_image.src_tick[31:0];
    ho_words[ImgTsrcHi]   = RegW'(ho_image.src_tick[TickW-1:32]);
    ho_words[ImgChip]     = RegW'(ho_image.chip);
    ho_words[ImgCodeFrac] = ho_image.code_frac;
    ho_words[ImgPeriod]   = ho_image.period;
    ho_words[ImgCarFw]    = ho_image.words.car_fw;
    ho_words[ImgCodeFw]   = ho_image.words.code_fw;
  end

  assign slot_issue = (state_q == SEQ_SLOT_READ) && (beat_q <= SnapBeatW'(LastImageBeat)) &&
      ram_ready;
  assign slot_write = (state_q == SEQ_SLOT_WRITE) && ram_ready;

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q          <= SEQ_IDLE;
      lost_q           <= 1'b0;
      cause_q          <= CAUSE_NONE;
      snapped_q        <= 1'b0;
      borrow_q         <= 1'b0;
      beat_q           <= '0;
      capture_q        <= 1'b0;
      result_q         <= '0;
      done_q           <= 1'b0;
      fail_q           <= 1'b0;
      cmd_finish_q     <= 1'b0;
      ho_done_q        <= 1'b0;
      ho_err_q         <= 1'b0;
      ho_cause_q       <= '0;
      rcfg_done_q      <= 1'b0;
      rcfg_done_kind_q <= RSEQ_GUARD_SNAP;
      rcfg_done_chan_q <= '0;
      rcfg_done_err_q  <= 1'b0;
    end else begin
      done_q       <= 1'b0;
      fail_q       <= 1'b0;
      cmd_finish_q <= 1'b0;
      ho_done_q    <= 1'b0;
      rcfg_done_q  <= 1'b0;
      capture_q    <= slot_issue;
      if (time_lost && state_q != SEQ_IDLE) begin
        lost_q <= 1'b1;
      end
      unique case (state_q)
        SEQ_IDLE: begin
          if (head_valid) begin
            state_q   <= SEQ_LOAD;
            lost_q    <= 1'b0;
            cause_q   <= CAUSE_NONE;
            snapped_q <= 1'b0;
          end
        end
        SEQ_LOAD: begin
          borrow_q <= 1'b0;
          beat_q   <= '0;
          unique case (req_q.kind)
            REQ_ROLLBACK:   state_q <= SEQ_SLOT_READ;
            REQ_GUARD_SNAP: state_q <= SEQ_SNAP_READ;
            default:        state_q <= SEQ_STAMP;
          endcase
        end
        SEQ_SLOT_READ: begin
          if (slot_issue) begin
            beat_q <= beat_q + 1'b1;
          end
          if (capture_q && capture_beat_q == LastImageBeat) begin
            state_q <= SEQ_SPAN_LOW;
          end
        end
        SEQ_STAMP: begin
          if (ctx.stamp_ack) begin
            if (ctx.stamp_err) begin
              cause_q <= CAUSE_STAMP;
              state_q <= SEQ_FINISH;
            end else if (is_snap) begin
              state_q <= SEQ_SNAP_READ;
            end else begin
              state_q <= SEQ_SPAN_LOW;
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
          end else if (keeps_epoch) begin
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
          borrow_q <= car_low_q[32];
          state_q  <= SEQ_CAR_HIGH;
        end
        SEQ_CAR_HIGH:   state_q <= SEQ_CODE_MUL;
        SEQ_CODE_MUL: begin
          if (mul_done) begin
            state_q <= SEQ_CODE_LOW;
          end
        end
        SEQ_CODE_LOW: begin
          borrow_q <= code_low_q[32];
          state_q  <= SEQ_CODE_MID;
        end
        SEQ_CODE_MID: begin
          borrow_q <= code_mid_q[32];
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
            if (req_q.kind == REQ_ROLLBACK) begin
              state_q <= SEQ_FINISH;
            end else if (req_q.kind == REQ_HANDOVER && !lost_q && !time_lost) begin
              state_q <= SEQ_SNAP_READ;
            end else begin
              state_q <= SEQ_RELEASE;
            end
          end
        end
        SEQ_SNAP_READ: begin
          if (ctx.rd_valid) begin
            state_q <= SEQ_SNAP_IMAGE;
          end
        end
        SEQ_SNAP_IMAGE: begin
          if (loop_image.valid) begin
            snapped_q <= 1'b1;
            state_q   <= releases ? SEQ_RELEASE : SEQ_PROMPT;
          end
        end
        SEQ_RELEASE: begin
          state_q <= snapped_q ? SEQ_PROMPT : SEQ_FINISH;
        end
        SEQ_PROMPT: begin
          if (seek.req_ready) begin
            state_q <= SEQ_PROMPT_WAIT;
          end
        end
        SEQ_PROMPT_WAIT: begin
          beat_q <= '0;
          if (seek.rsp_valid) begin
            if (seek.rsp_err) begin
              cause_q <= CAUSE_SEEK;
              state_q <= SEQ_FINISH;
            end else if (lost_q || time_lost) begin
              // Ticks of a lost time base mean nothing, so nothing is kept
              state_q <= SEQ_FINISH;
            end else if (req_q.kind == REQ_GUARD_SNAP) begin
              state_q <= SEQ_SLOT_WRITE;
            end else begin
              state_q <= SEQ_OFFER;
            end
          end
        end
        SEQ_SLOT_WRITE: begin
          if (slot_write) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q == SnapBeatW'(LastImageBeat)) begin
              beat_q  <= '0;
              state_q <= req_q.to_ring ? SEQ_OFFER : SEQ_FINISH;
            end
          end
        end
        SEQ_OFFER: begin
          beat_q <= '0;
          if (unit_ready) begin
            state_q <= unit_accept ? SEQ_SEND : SEQ_FINISH;
          end
        end
        SEQ_SEND: begin
          if (beat_ready) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q == LastSnapBeat) begin
              state_q <= SEQ_FINISH;
            end
          end
        end
        SEQ_FINISH: begin
          state_q <= SEQ_IDLE;
          if (is_cmd) begin
            cmd_finish_q    <= 1'b1;
            result_q.failed <= failed;
            if (cause_q == CAUSE_NONE && (lost_q || time_lost)) begin
              result_q.cause <= CAUSE_TIME;
            end else begin
              result_q.cause <= cause_q;
            end
            result_q.kind       <= (req_q.kind == REQ_RESTORE);
            result_q.chan       <= req_q.chan;
            result_q.stamp      <= stamp_q;
            result_q.next_epoch <= next_epoch_q;
            if (failed) begin
              fail_q <= 1'b1;
            end else begin
              done_q <= 1'b1;
            end
          end else if (req_q.kind == REQ_HANDOVER) begin
            ho_done_q <= 1'b1;
            ho_err_q  <= failed;
            if (cause_q == CAUSE_NONE && failed) begin
              ho_cause_q <= 3'(CAUSE_TIME);
            end else begin
              ho_cause_q <= 3'(cause_q);
            end
          end else begin
            rcfg_done_q      <= 1'b1;
            rcfg_done_chan_q <= req_q.chan;
            rcfg_done_err_q  <= failed;
            unique case (req_q.kind)
              REQ_SOFT_SNAP: rcfg_done_kind_q <= RSEQ_SOFT_SNAP;
              REQ_ROLLBACK:  rcfg_done_kind_q <= RSEQ_ROLLBACK;
              default:       rcfg_done_kind_q <= RSEQ_GUARD_SNAP;
            endcase
          end
        end
        default:        state_q <= SEQ_IDLE;
      endcase
    end
  end

  // Working registers
  always_ff @(posedge clk) begin
    if (capture_q) begin
      work_q[32'(capture_beat_q)*WordsPerBeat+:WordsPerBeat] <= ram_rdata;
    end
    if (slot_issue) begin
      capture_beat_q <= ImageBeatW'(beat_q);
    end
    unique case (state_q)
      SEQ_IDLE: begin
        if (head_valid) begin
          req_q   <= head;
          stamp_q <= head.block;
        end
      end
      SEQ_LOAD: begin
        if (req_q.kind == REQ_HANDOVER) begin
          work_q <= ho_words;
        end else if (is_cmd) begin
          work_q <= slot_image;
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
      SEQ_SPAN_HIGH: begin
        span_q[ElapsedW-1:32] <= span_high;
        if (req_q.kind == REQ_ROLLBACK) begin
          seek_bank_q <= req_q.bank;
        end else if (req_q.chan < ChanW'(NumChannels)) begin
          seek_bank_q <= (req_q.kind == REQ_RESTORE) ? chan_bank : !chan_bank;
        end
      end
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
      SEQ_CAR_LOW:  car_phase_q <= car_low_q[31:0];
      SEQ_CAR_HIGH: car_cycles_q <= borrow_q ? car_sum_up_q : car_sum_q;
      SEQ_CODE_LOW: code_frac_q <= code_low_q[31:0];
      SEQ_CODE_MID: advance_q[31:0] <= code_mid_q[31:0];
      SEQ_CODE_HIGH: begin
        advance_q[AdvanceW-1:32] <= product[ProductW-9-:AdvanceW-32] + (AdvanceW - 32)'(borrow_q);
      end
      SEQ_SEEK_WAIT: begin
        if (seek.rsp_valid) begin
          base_q <= seek.rsp_base;
        end
      end
      SEQ_SNAP_READ: begin
        if (ctx.rd_valid) begin
          work_q[ImgTsrcLo]    <= first_sample[31:0];
          work_q[ImgTsrcHi]    <= RegW'(first_sample[TickW-1:32]);
          work_q[ImgCarPhase]  <= ctx.rd_state.car_phase;
          work_q[ImgCarCycles] <= ctx.rd_state.car_cycles;
          work_q[ImgCodeFrac]  <= ctx.rd_state.code_frac;
          work_q[ImgCarFw]     <= ctx.rd_words.car_fw;
          work_q[ImgCodeFw]    <= ctx.rd_words.code_fw;
          work_q[ImgNextEpoch] <= ctx.rd_state.next_epoch;
          work_q[ImgFlags]     <= RegW'(1);
          base_q               <= ctx.rd_state.code;
          status_q             <= ctx.rd_status;
        end
      end
      SEQ_SNAP_IMAGE: begin
        if (loop_image.valid) begin
          work_q[ImgLoopFirst+:LoopImageWords] <= loop_image.image;
        end
      end
      SEQ_PROMPT_WAIT: begin
        if (seek.rsp_valid) begin
          work_q[ImgChip]   <= RegW'(seek.rsp_base.chip);
          work_q[ImgPeriod] <= seek.rsp_base.period;
          work_q[ImgSec]    <= RegW'(seek.rsp_base.sec);
        end
      end
      default:      ;
    endcase
  end

  // Scheduler
  assign ctx.stamp_req = (state_q == SEQ_STAMP);
  always_comb begin
    unique case (req_q.kind)
      REQ_RESTORE:   ctx.stamp_kind = STAMP_RESTORE;
      REQ_SOFT_SNAP: ctx.stamp_kind = STAMP_SNAPSHOT;
      default:       ctx.stamp_kind = STAMP_START;
    endcase
  end
  assign ctx.stamp_chan = req_q.chan;
  assign ctx.rd_req = (state_q == SEQ_READ || state_q == SEQ_SNAP_READ);
  assign ctx.rd_chan = req_q.chan;
  assign ctx.wr_req = (state_q == SEQ_WRITE);
  assign ctx.wr_chan = req_q.chan;
  assign ctx.wr_start = is_start;
  assign ctx.wr_state = '{
          car_cycles: car_cycles_q,
          car_phase: car_phase_q,
          code_frac: code_frac_q,
          code: base_q,
          acc: '0,
          next_epoch: next_epoch_q,
          partial: 1'b1
      };
  assign ctx.wr_words = '{car_fw: work_q[ImgCarFw], code_fw: work_q[ImgCodeFw]};
  assign ctx.release_req = (state_q == SEQ_RELEASE) && releases;
  assign ctx.release_chan = req_q.chan;

  // Code generator: the restore seek, or the prompt of a snapshot
  assign seek.req_valid = (state_q == SEQ_SEEK || state_q == SEQ_PROMPT);
  assign seek.chan = req_q.chan;
  always_comb begin
    if (state_q == SEQ_PROMPT) begin
      seek.bank    = status_q.bank;
      seek.chip    = base_q.chip;
      seek.sec     = base_q.sec;
      seek.period  = base_q.period;
      seek.advance = PromptAdvance;
    end else begin
      seek.bank    = seek_bank_q;
      seek.chip    = work_q[ImgChip][ChipW-1:0];
      seek.sec     = work_q[ImgSec][SecIdxW-1:0];
      seek.period  = work_q[ImgPeriod];
      seek.advance = advance_q;
    end
  end

  // Loop processor
  assign init.req = (state_q == SEQ_INIT);
  assign init.chan = req_q.chan;
  assign init.words = '{car_fw: work_q[ImgCarFw], code_fw: work_q[ImgCodeFw]};
  assign init.full = work_q[ImgFlags][0];
  assign init.image = work_q[ImgLoopFirst+:LoopImageWords];

  assign loop_image.req = (state_q == SEQ_SNAP_IMAGE);
  assign loop_image.chan = req_q.chan;

  // Guard slots
  assign ram_req = slot_issue || slot_write;
  assign ram_we = (state_q == SEQ_SLOT_WRITE);
  assign ram_addr = {req_q.slot, beat_q[ImageBeatW-1:0]};
  assign ram_wdata = work_q[32'(beat_q[ImageBeatW-1:0])*WordsPerBeat+:WordsPerBeat];

  // Snapshot record
  always_comb begin
    header            = '0;
    header.rtype      = REC_SNAP;
    header.state      = 3'(status_q.state);
    header.bank       = status_q.bank;
    header.chan       = req_q.chan;
    header.pending    = status_q.pending;
    header.guard_open = status_q.guard_open;
    header.block      = stamp_q;
    unique case (req_q.kind)
      REQ_GUARD_SNAP: begin
        header.source = SRC_GUARD;
        header.slot   = req_q.slot;
      end
      REQ_HANDOVER: header.source = SRC_HANDOVER;
      default:      header.source = SRC_SOFTWARE;
    endcase
  end

  // Beat k of the record holds image beat k - 1
  assign send_beat = beat_q[ImageBeatW-1:0] - 1'b1;
  assign unit_valid = (state_q == SEQ_OFFER);
  assign unit_beats = UnitBeatsW'(SnapBeats);
  assign beat_valid = (state_q == SEQ_SEND);
  assign beat_last = (state_q == SEQ_SEND) && (beat_q == LastSnapBeat);
  assign beat_data  = (beat_q == '0) ? AxiDataW'(header) :
      work_q[32'(send_beat)*WordsPerBeat+:WordsPerBeat];

  assign take = (state_q == SEQ_IDLE) && head_valid;

  assign result = result_q;
  assign done_pulse = done_q;
  assign fail_pulse = fail_q;
  assign cmd_finish = cmd_finish_q;
  assign ho_done = ho_done_q;
  assign ho_err = ho_err_q;
  assign ho_cause = ho_cause_q;
  assign rcfg_done = rcfg_done_q;
  assign rcfg_done_kind = rcfg_done_kind_q;
  assign rcfg_done_chan = rcfg_done_chan_q;
  assign rcfg_done_err = rcfg_done_err_q;

endmodule

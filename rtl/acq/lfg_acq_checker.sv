// Assertions on the acquisition unit's ports, FIFOs and sequencing, bound into lfg_acq
module lfg_acq_checker
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Result stream
    input logic                  unit_valid,
    input logic [UnitBeatsW-1:0] unit_beats,
    input logic                  unit_ready,
    input logic                  unit_accept,
    input logic                  beat_valid,
    input logic                  beat_ready,
    input logic                  beat_last,

    // Register bus
    input logic reg_req,
    input logic reg_ack,

    // Fill
    input logic                    fill_req_valid,
    input logic                    fill_req_ready,
    input logic                    fill_beat_valid,
    input logic                    fill_beat_last,
    input logic                    fill_beat_err,
    input logic                    fill_start,
    input logic                    filling,
    input logic                    fill_done,
    input logic                    fill_failed,
    input logic [       ChipW-1:0] code_length,
    input logic                    code_write,
    input logic [CodeBufAddrW-1:0] code_write_addr,

    // Handover
    input logic                        ho_req,
    input logic        [    ChanW-1:0] ho_chan,
    input logic        [    TickW-1:0] ho_src_tick,
    input logic        [    ChipW-1:0] ho_chip,
    input logic        [CodeFracW-1:0] ho_code_frac,
    input logic        [  PeriodW-1:0] ho_period,
    input loop_words_t                 ho_words,
    input logic                        ho_ack,
    input logic                        ho_done,

    // Internals
    input logic           capturing,
    input logic           searching,
    input logic           snap_write,
    input logic           decbuf_push,
    input logic           decbuf_full,
    input logic           code_push,
    input logic     [2:0] code_count,
    input lane_op_t       op,
    input logic           word_valid,
    input logic     [3:0] serial_left
);

  logic [1:0] beats_left_q;
  logic       ho_open_q;

  // Units and beats
  a_unit_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    unit_valid && !unit_ready |=> unit_valid && $stable(
      unit_beats
  ));

  a_unit_beats :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) unit_valid |-> unit_beats == UnitBeatsW'(2));

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      beats_left_q <= '0;
    end else if (unit_valid && unit_ready && unit_accept) begin
      beats_left_q <= 2'd2;
    end else if (beat_valid && beat_ready) begin
      beats_left_q <= beats_left_q - 1'b1;
    end
  end

  a_beat_after_accept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) beat_valid |-> beats_left_q != '0);

  a_beat_last :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    beat_valid |-> beat_last == (beats_left_q == 2'd1));

  a_no_unit_during_beats :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) unit_valid |-> beats_left_q == '0);

  // Register bus
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) reg_ack |=> !reg_ack);

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) reg_ack |-> $past(reg_req));

  // Fill request
  a_fill_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    fill_req_valid && !fill_req_ready |=> fill_req_valid);

  // Code buffer fill: one fill at a time, words written only inside a taken
  // fill, from word 0 in order, and done after the last beat with one word
  // per eight chips of the length
  localparam int unsigned FillChips = 8;
  localparam int unsigned FillWordsW = CodeBufAddrW + 1;

  logic                  fill_taken_q;
  logic [FillWordsW-1:0] fill_words_q;
  logic                  fill_end;

  assign fill_end = fill_taken_q && fill_beat_valid && fill_beat_last;

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      fill_taken_q <= 1'b0;
      fill_words_q <= '0;
    end else begin
      if (fill_req_valid && fill_req_ready) begin
        fill_taken_q <= 1'b1;
        fill_words_q <= '0;
      end else if (fill_end) begin
        fill_taken_q <= 1'b0;
      end
      if (code_write) begin
        fill_words_q <= fill_words_q + 1'b1;
      end
    end
  end

  a_fill_start_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_start |-> !filling && !fill_taken_q);

  a_fill_request_started :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_req_valid && !$past(
      fill_req_valid
  ) |-> $past(
      fill_start
  ));

  a_code_write_taken :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    code_write |-> fill_taken_q && fill_beat_valid && !fill_beat_err);

  a_code_write_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    code_write |-> (FillWordsW'(code_write_addr) == fill_words_q) &&
      (fill_words_q < FillWordsW'(CodeBufWords)));

  a_fill_beat_written :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    fill_taken_q && fill_beat_valid && !fill_beat_err |-> code_write);

  a_fill_done_after_last :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_done |-> $past(
      fill_end && !fill_beat_err
  ));

  a_fill_done_words :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    fill_done |-> fill_words_q == FillWordsW'((32'(code_length) + FillChips - 1) >> $clog2(
      FillChips
  )));

  a_fill_failed_refused :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_failed |-> $past(
      fill_end && fill_beat_err
  ) && !fill_done);

  c_code_fill_done :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_done);

  // Handover: request and image held until ack, then one done per request
  a_handover_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    ho_req && !ho_ack |=> ho_req && $stable(
      {ho_chan, ho_src_tick, ho_chip, ho_code_frac, ho_period, ho_words}
  ));

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      ho_open_q <= 1'b0;
    end else if (ho_req && ho_ack) begin
      ho_open_q <= 1'b1;
    end else if (ho_done) begin
      ho_open_q <= 1'b0;
    end
  end

  a_handover_one_outstanding :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ho_req |-> !ho_open_q);

  a_handover_done_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ho_done |-> ho_open_q);

  a_handover_ack_needs_req :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ho_ack |-> ho_req);

  a_handover_code_word :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ho_req |-> ho_words.code_fw <= CodeWordMax);

  // Capture and search exclude each other, and only a capture writes the snapshot
  a_capture_or_search :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(capturing && searching));

  a_snapshot_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) snap_write |-> capturing);

  // FIFOs never overflow
  a_decbuf_fifo :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) decbuf_push |-> !decbuf_full);

  a_code_fifo :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) code_push |-> code_count < 3'd4);

  // A lane operation never both adds and drains
  a_op_exclusive :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(op.acc_en && op.drain_en));

  a_sample_shifts :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) op.acc_en |-> op.shift_en);

  // The selector has emptied its serializer before the next word
  a_serial_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) word_valid |-> serial_left <= 4'd1);

endmodule

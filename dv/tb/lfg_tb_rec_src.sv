// Record producer for one DMA ring: offers queued units, streams their beats
module lfg_tb_rec_src
  import lfg_tb_dma_pkg::*;
#(
    parameter int unsigned Ring = 0
) (
    input logic clk,
    input logic rst_n,
    lfg_rec_if.producer rec
);

  typedef struct {
    int unsigned seq;
    int unsigned beats;
  } unit_t;

  typedef enum {
    SRC_IDLE,
    SRC_OFFER,
    SRC_STREAM
  } src_state_e;

  unit_t       queue            [$];
  unit_t       current;
  src_state_e  state = SRC_IDLE;
  int unsigned next_seq = 0;
  int unsigned beat = 0;
  int unsigned capacity = 0;
  int unsigned own_drops = 0;
  int unsigned beat_pct = 100;
  int unsigned dropped_seqs     [$];

  // Queue a unit; with a capacity set, a full producer drops it and counts it
  function automatic int unsigned push_unit(input int unsigned beats);
    unit_t unit;
    unit.seq   = next_seq;
    unit.beats = beats;
    next_seq++;
    if (capacity != 0 && queue.size() + (state != SRC_IDLE) >= capacity) begin
      own_drops++;
      dropped_seqs.push_back(unit.seq);
      return 0;
    end
    queue.push_back(unit);
    return 1;
  endfunction

  function automatic logic idle();
    return state == SRC_IDLE && queue.size() == 0;
  endfunction

  function automatic logic streaming();
    return state == SRC_STREAM;
  endfunction

  // Offer a unit from the caller's time step instead of the next edge, so that
  // a test can meet the first edge after a reset with it
  function automatic void offer_now(input int unsigned beats);
    current.seq   = next_seq;
    current.beats = beats;
    next_seq++;
    rec.unit_valid <= 1'b1;
    rec.unit_beats <= beats[9:0];
    state = SRC_OFFER;
  endfunction

  // A reset loses the unit in progress and everything queued
  function automatic void clear();
    queue.delete();
    state = SRC_IDLE;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rec.unit_valid <= 1'b0;
      rec.unit_beats <= '0;
      rec.beat_valid <= 1'b0;
      rec.beat_data  <= '0;
      rec.beat_last  <= 1'b0;
      state = SRC_IDLE;
    end else begin
      case (state)
        SRC_IDLE: begin
          if (queue.size() != 0) begin
            current = queue.pop_front();
            rec.unit_valid <= 1'b1;
            rec.unit_beats <= current.beats[9:0];
            state = SRC_OFFER;
          end
        end
        SRC_OFFER: begin
          if (rec.unit_ready) begin
            rec.unit_valid <= 1'b0;
            if (rec.unit_accept) begin
              beat  = 0;
              state = SRC_STREAM;
            end else begin
              state = SRC_IDLE;
            end
          end
        end
        default: begin
          if (rec.beat_valid && rec.beat_ready) begin
            beat++;
          end
          if (beat == current.beats) begin
            rec.beat_valid <= 1'b0;
            state = SRC_IDLE;
          end else if (!rec.beat_valid || rec.beat_ready) begin
            if ($urandom_range(99) < beat_pct) begin
              rec.beat_valid <= 1'b1;
              rec.beat_data  <= beat_word(Ring, current.seq, beat, current.beats);
              rec.beat_last  <= beat + 1 == current.beats;
            end else begin
              rec.beat_valid <= 1'b0;
            end
          end
        end
      endcase
    end
  end

endmodule

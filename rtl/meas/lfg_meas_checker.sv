// Assertions on the measurement unit's epochs, records and handshakes
//
// The checker keeps its own view of every open epoch from the membership it
// sees at the grid's reach, the halts and the latches, and checks each
// published unit against it: one index per unit, never twice, and every
// expected channel present or halted.
module lfg_meas_checker
  import lfg_pkg::*;
  import lfg_meas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          word_done,
    input logic         [     TickW-1:0] wr_tick,
    input logic                          time_lost,
    input logic                          reach,
    input logic         [    EpochW-1:0] reach_index,
    input logic         [     TickW-1:0] reach_tick,
    input logic                          pend_valid,
    input logic         [     TickW-1:0] pend_tick,
    input epoch_entry_t [OpenEpochs-1:0] table_entry,
    input logic         [SlotCountW-1:0] slots_used,

    input logic [NumChannels-1:0] member,
    input logic                   halt_valid,
    input logic [      ChanW-1:0] halt_chan,
    input logic                   latch_valid,
    input obs_t                   latch_obs,

    input logic                  unit_valid,
    input logic [UnitBeatsW-1:0] unit_beats,
    input logic                  unit_ready,
    input logic                  unit_accept,
    input logic                  beat_valid,
    input logic                  beat_ready,
    input logic [  AxiDataW-1:0] beat_data,
    input logic                  beat_last,

    input logic ram_req,
    input logic ram_we,
    input logic ram_ready,

    input logic stamp_req,
    input logic stamp_ack,
    input logic rd_req,
    input logic rd_valid,
    input logic wr_req,
    input logic wr_ack,
    input logic seek_valid,
    input logic seek_ready,
    input logic init_req,
    input logic init_ack
);

  // Latches of channels whose events were in flight at time lost drain
  // within this many cycles
  localparam int unsigned DrainCycles = 512;
  localparam int unsigned MinPeriod = 40_920 - StepMax;
  localparam int unsigned MaxPeriod = 40_920_001 + StepMax;

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst_n !== 1'b1);

  typedef struct {
    logic [NumChannels-1:0] expected;
    logic [NumChannels-1:0] received;
    logic [NumChannels-1:0] left;
  } epoch_view_t;

  epoch_view_t              open_view      [logic [EpochW-1:0]];
  bit                       published_index[logic [EpochW-1:0]];
  bit                       dropped_index  [logic [EpochW-1:0]];
  int unsigned              since_lost;
  logic                     pend_q;
  logic        [ TickW-1:0] step;
  logic        [ TickW-1:0] reached_tick_q;
  logic                     after_reach_q;
  logic                     in_unit;
  int unsigned              beats_left;
  int unsigned              beat_number;
  hdr_beat0_t               header;
  logic        [      95:0] unit_mask;
  int                       last_chan;
  logic        [EpochW-1:0] unit_index;

  function automatic logic in_table(input logic [EpochW-1:0] index, input logic [TickW-1:0] tick);
    for (int entry = 0; entry < OpenEpochs; entry++) begin
      if (table_entry[entry].valid && table_entry[entry].index == index &&
          table_entry[entry].tick == tick) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Grid: every epoch is in the table before the writer reaches it, and
  // never passed unseen
  assert property (reach |-> in_table(reach_index, reach_tick))
  else $error("meas: epoch %0d reached without a table entry", reach_index);

  assert property (pend_valid && !reach && !time_lost |-> !tick_before(pend_tick, wr_tick))
  else $error("meas: writer passed epoch tick %0d unseen", pend_tick);

  // A newly fixed tick lies one period, give or take a phase step, after
  // the one just reached
  assign step = pend_tick - reached_tick_q;

  always_ff @(posedge clk) begin
    if (!rst_n || time_lost) begin
      pend_q        <= 1'b0;
      after_reach_q <= 1'b0;
    end else begin
      pend_q <= pend_valid;
      if (reach) begin
        reached_tick_q <= reach_tick;
        after_reach_q  <= 1'b1;
      end
      if (pend_valid && !pend_q) begin
        after_reach_q <= 1'b0;
        assert (!tick_before(pend_tick, wr_tick))
        else $error("meas: epoch tick %0d fixed after the writer passed it", pend_tick);
        if (after_reach_q) begin
          assert (step >= TickW'(MinPeriod) && step <= TickW'(MaxPeriod))
          else $error("meas: epoch tick %0d only %0d ticks after the last", pend_tick, step);
        end
      end
    end
  end

  // Handshakes hold until answered
  assert property (stamp_req && !stamp_ack |=> stamp_req);
  assert property (rd_req && !rd_valid |=> rd_req);
  assert property (wr_req && !wr_ack |=> wr_req);
  assert property (seek_valid && !seek_ready |=> seek_valid);
  assert property (init_req && !init_ack |=> init_req);
  assert property (unit_valid && !unit_ready |=> unit_valid && $stable(unit_beats));
  assert property (ram_req && ram_we |-> ram_ready)
  else $error("meas: latch write while the slot RAM is busy");

  // Epoch view
  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      open_view.delete();
      published_index.delete();
      dropped_index.delete();
      since_lost <= DrainCycles;
    end else begin
      if (time_lost) begin
        since_lost <= 0;
        open_view.delete();
      end else if (since_lost < DrainCycles) begin
        since_lost <= since_lost + 1;
      end

      if (halt_valid) begin
        foreach (open_view[index]) begin
          open_view[index].left[halt_chan] = 1'b1;
        end
      end

      if (latch_valid && !time_lost) begin
        if (open_view.exists(latch_obs.core.epoch)) begin
          epoch_view_t view;
          view = open_view[latch_obs.core.epoch];
          assert (view.expected[latch_obs.chan] && !view.received[latch_obs.chan] ||
                  view.left[latch_obs.chan] || since_lost < DrainCycles)
          else
            $error(
                "meas: latch of channel %0d for epoch %0d not expected",
                latch_obs.chan,
                latch_obs.core.epoch
            );
          if (view.expected[latch_obs.chan] && !view.left[latch_obs.chan]) begin
            open_view[latch_obs.core.epoch].received[latch_obs.chan] = 1'b1;
          end
        end else begin
          assert (since_lost < DrainCycles || dropped_index.exists(latch_obs.core.epoch))
          else $error("meas: latch for epoch %0d with no open slot", latch_obs.core.epoch);
        end
      end

      if (reach && !time_lost && slots_used != SlotCountW'(EpochSlots)) begin
        epoch_view_t view;
        view.expected = member;
        view.received = '0;
        view.left = '0;
        if (halt_valid) begin
          view.expected[halt_chan] = 1'b0;
        end
        open_view[reach_index] = view;
      end
      if (reach && !time_lost && slots_used == SlotCountW'(EpochSlots)) begin
        dropped_index[reach_index] = 1'b1;
      end
    end
  end

  // Published units: one index, never twice, every expected channel present
  // or halted, records in ascending channel order
  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      in_unit     <= 1'b0;
      beats_left  <= 0;
      beat_number <= 0;
    end else begin
      assert (!beat_valid || in_unit)
      else $error("meas: beat outside an accepted unit");
      if (unit_valid && unit_ready && unit_accept) begin
        in_unit     <= 1'b1;
        beats_left  <= unit_beats;
        beat_number <= 0;
      end
      if (beat_valid && beat_ready && in_unit) begin
        assert (beat_last == (beats_left == 1))
        else $error("meas: beat_last on beat %0d of %0d", beat_number, beats_left);
        beats_left  <= beats_left - 1;
        beat_number <= beat_number + 1;
        if (beats_left == 1) begin
          in_unit <= 1'b0;
        end
        if (beat_number == 0) begin
          header = hdr_beat0_t'(beat_data);
          unit_index = header.epoch;
          assert (header.rtype == REC_HEADER && unit_beats == 2 + 2 * header.count)
          else $error("meas: bad epoch header");
          assert (!published_index.exists(header.epoch))
          else $error("meas: epoch %0d published twice", header.epoch);
          published_index[header.epoch] = 1'b1;
          last_chan = -1;
        end else if (beat_number == 1) begin
          unit_mask = beat_data[95:0];
          if (open_view.exists(unit_index)) begin
            epoch_view_t view;
            view = open_view[unit_index];
            for (int chan = 0; chan < NumChannels; chan++) begin
              assert (!view.expected[chan] || unit_mask[chan] || view.left[chan])
              else $error("meas: epoch %0d published without channel %0d", unit_index, chan);
              assert (!unit_mask[chan] || view.expected[chan])
              else
                $error("meas: epoch %0d lists channel %0d that was not expected", unit_index, chan);
            end
            open_view.delete(unit_index);
          end
        end else if (beat_number[0] == 1'b0) begin
          obs_beat0_t record;
          record = obs_beat0_t'(beat_data);
          assert (record.rtype == REC_OBS && int'(record.chan) > last_chan &&
                  unit_mask[record.chan])
          else
            $error(
                "meas: record of channel %0d out of order in epoch %0d", record.chan, unit_index
            );
          last_chan = int'(record.chan);
        end
      end
    end
  end

endmodule

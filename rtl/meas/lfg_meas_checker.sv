// Assertions on the measurement unit's epochs, records and handshakes
//
// The checker keeps its own view of every open epoch from the membership it
// sees at the grid's reach, the halts and the latches, and checks each
// published unit against it: one index per unit, never twice, every
// expected channel present or halted, and every latched channel present.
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

  epoch_view_t                   open_view        [logic [EpochW-1:0]];
  bit                            published_index  [logic [EpochW-1:0]];
  bit                            dropped_index    [logic [EpochW-1:0]];
  int unsigned                   since_lost;
  logic                          pend_q;
  logic                          pend_new;
  logic        [      TickW-1:0] step;
  logic        [      TickW-1:0] reached_tick_q;
  logic                          after_reach_q;

  // Latch outcomes, one cycle after the latch
  logic                          latch_seen_q;
  logic                          latch_open_q;
  logic                          latch_wanted_q;
  logic                          latch_draining_q;
  logic                          latch_dropped_q;
  logic        [      ChanW-1:0] latch_chan_q;
  logic        [     EpochW-1:0] latch_epoch_q;

  // Published units
  logic                          in_unit;
  int unsigned                   beats_left;
  int unsigned                   beat_number;
  logic                          beat_take;
  logic                          header_take;
  logic                          mask_take;
  logic                          record_take;
  hdr_beat0_t                    header;
  obs_beat0_t                    record;
  logic        [           95:0] unit_mask;
  int                            last_chan;
  logic        [     EpochW-1:0] unit_index;
  logic                          header_q;
  logic                          header_repeat_q;
  logic        [     EpochW-1:0] header_epoch_q;
  logic                          mask_q;
  logic        [NumChannels-1:0] mask_expected_q;
  logic        [NumChannels-1:0] mask_received_q;
  logic        [NumChannels-1:0] mask_left_q;
  logic        [NumChannels-1:0] mask_listed;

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
  else $error("meas: epoch %0d reached without a table entry", $sampled(reach_index));

  assert property (pend_valid && !reach && !time_lost |-> !tick_before(pend_tick, wr_tick))
  else $error("meas: writer passed epoch tick %0d unseen", $sampled(pend_tick));

  // A newly fixed tick lies one period, give or take a phase step, after
  // the one just reached
  assign step = pend_tick - reached_tick_q;
  assign pend_new = pend_valid && !pend_q && !time_lost;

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
      end
    end
  end

  assert property (pend_new |-> !tick_before(pend_tick, wr_tick))
  else $error("meas: epoch tick %0d fixed after the writer passed it", $sampled(pend_tick));

  assert property (pend_new && after_reach_q |->
      step >= TickW'(MinPeriod) && step <= TickW'(MaxPeriod))
  else
    $error(
        "meas: epoch tick %0d only %0d ticks after the last", $sampled(pend_tick), $sampled(step)
    );

  // Handshakes hold until answered
  assert property (stamp_req && !stamp_ack |=> stamp_req);
  assert property (rd_req && !rd_valid |=> rd_req);
  assert property (wr_req && !wr_ack |=> wr_req);
  assert property (seek_valid && !seek_ready |=> seek_valid);
  assert property (init_req && !init_ack |=> init_req);
  assert property (unit_valid && !unit_ready |=> unit_valid && $stable(unit_beats));
  assert property (ram_req && ram_we |-> ram_ready)
  else $error("meas: latch write while the slot RAM is busy");

  // Epoch view. A latch counts ahead of a halt of its channel in the same
  // cycle, so it is looked up before the halt is applied.
  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      open_view.delete();
      published_index.delete();
      dropped_index.delete();
      since_lost   <= DrainCycles;
      latch_seen_q <= 1'b0;
    end else begin
      latch_seen_q <= latch_valid && !time_lost;
      if (latch_valid && !time_lost) begin
        latch_chan_q     <= latch_obs.chan;
        latch_epoch_q    <= latch_obs.core.epoch;
        latch_open_q     <= open_view.exists(latch_obs.core.epoch);
        latch_wanted_q   <= 1'b0;
        latch_draining_q <= (since_lost < DrainCycles);
        latch_dropped_q  <= dropped_index.exists(latch_obs.core.epoch);
        if (open_view.exists(latch_obs.core.epoch)) begin
          epoch_view_t view;
          view = open_view[latch_obs.core.epoch];
          latch_wanted_q <= view.expected[latch_obs.chan] && !view.received[latch_obs.chan] ||
              view.left[latch_obs.chan];
          if (view.expected[latch_obs.chan] && !view.left[latch_obs.chan]) begin
            open_view[latch_obs.core.epoch].received[latch_obs.chan] = 1'b1;
          end
        end
      end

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

  assert property (latch_seen_q && latch_open_q |-> latch_wanted_q || latch_draining_q)
  else
    $error(
        "meas: latch of channel %0d for epoch %0d not expected",
        $sampled(
            latch_chan_q
        ),
        $sampled(
            latch_epoch_q
        )
    );

  assert property (latch_seen_q && !latch_open_q |-> latch_draining_q || latch_dropped_q)
  else $error("meas: latch for epoch %0d with no open slot", $sampled(latch_epoch_q));

  // Published units: one index, never twice, every expected channel present
  // or halted, every latched channel present, records in ascending channel
  // order
  assign beat_take = beat_valid && beat_ready && in_unit;
  assign header_take = beat_take && (beat_number == 0);
  assign mask_take = beat_take && (beat_number == 1);
  assign record_take = beat_take && (beat_number >= 2) && (beat_number[0] == 1'b0);
  assign header = hdr_beat0_t'(beat_data);
  assign record = obs_beat0_t'(beat_data);
  assign mask_listed = unit_mask[NumChannels-1:0];

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      in_unit     <= 1'b0;
      beats_left  <= 0;
      beat_number <= 0;
      header_q    <= 1'b0;
      mask_q      <= 1'b0;
    end else begin
      header_q <= header_take;
      mask_q   <= 1'b0;
      if (unit_valid && unit_ready && unit_accept) begin
        in_unit     <= 1'b1;
        beats_left  <= unit_beats;
        beat_number <= 0;
      end
      if (beat_take) begin
        beats_left  <= beats_left - 1;
        beat_number <= beat_number + 1;
        if (beats_left == 1) begin
          in_unit <= 1'b0;
        end
      end
      if (header_take) begin
        unit_index      <= header.epoch;
        header_epoch_q  <= header.epoch;
        header_repeat_q <= published_index.exists(header.epoch);
        published_index[header.epoch] = 1'b1;
        last_chan <= -1;
      end
      if (mask_take) begin
        unit_mask <= beat_data[95:0];
        if (open_view.exists(unit_index)) begin
          mask_q          <= 1'b1;
          mask_expected_q <= open_view[unit_index].expected;
          mask_received_q <= open_view[unit_index].received;
          mask_left_q     <= open_view[unit_index].left;
          open_view.delete(unit_index);
        end
      end
      if (record_take) begin
        last_chan <= int'(record.chan);
      end
    end
  end

  assert property (beat_valid |-> in_unit)
  else $error("meas: beat outside an accepted unit");

  assert property (beat_take |-> beat_last == (beats_left == 1))
  else $error("meas: beat_last on beat %0d of %0d", $sampled(beat_number), $sampled(beats_left));

  assert property (header_take |->
      header.rtype == REC_HEADER && beats_left == 2 + 2 * int'(header.count))
  else $error("meas: bad epoch header");

  assert property (header_q |-> !header_repeat_q)
  else $error("meas: epoch %0d published twice", $sampled(header_epoch_q));

  assert property (mask_q |-> (mask_expected_q & ~mask_listed & ~mask_left_q) == '0)
  else
    $error(
        "meas: epoch %0d published without channels %h",
        $sampled(
            unit_index
        ),
        $sampled(
            mask_expected_q & ~mask_listed & ~mask_left_q
        )
    );

  assert property (mask_q |-> (mask_listed & ~mask_expected_q) == '0)
  else
    $error(
        "meas: epoch %0d lists channels %h that were not expected",
        $sampled(
            unit_index
        ),
        $sampled(
            mask_listed & ~mask_expected_q
        )
    );

  assert property (mask_q |-> (mask_received_q & ~mask_listed) == '0)
  else
    $error(
        "meas: epoch %0d left out latched channels %h",
        $sampled(
            unit_index
        ),
        $sampled(
            mask_received_q & ~mask_listed
        )
    );

  assert property (record_take |->
      record.rtype == REC_OBS && int'(record.chan) > last_chan && unit_mask[record.chan])
  else
    $error(
        "meas: record of channel %0d out of order in epoch %0d",
        $sampled(
            record.chan
        ),
        $sampled(
            unit_index
        )
    );

  // Cover points: consecutive epochs one period apart at 1 kHz and at 1 Hz,
  // within a tick either way for the steered fraction
  localparam logic [TickW-1:0] Period1kHz = TickW'(40_920);
  localparam logic [TickW-1:0] Period1Hz = TickW'(40_920_000);

  logic [TickW-1:0] cover_tick_q;
  logic             cover_seen_q;
  logic [TickW-1:0] cover_step;

  assign cover_step = reach_tick - cover_tick_q;

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1 || time_lost) begin
      cover_seen_q <= 1'b0;
    end else if (reach) begin
      cover_tick_q <= reach_tick;
      cover_seen_q <= 1'b1;
    end
  end

  c_epoch_1khz :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      reach && cover_seen_q && (cover_step >= Period1kHz - 1) && (cover_step <= Period1kHz + 1));
  c_epoch_1hz :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      reach && cover_seen_q && (cover_step >= Period1Hz - 1) && (cover_step <= Period1Hz + 1));
  c_epoch_slots_full :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      reach && !time_lost && (slots_used == SlotCountW'(EpochSlots)));

endmodule

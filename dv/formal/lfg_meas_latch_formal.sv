// Proof harness: epoch slots of the measurement unit at four channels
//
// The grid is abstracted to free reaches with indices counting up from zero
// and free ticks, and every latch carries its epoch index in the carrier
// cycle field as a tag. We watch one epoch W, chosen freely in each reset,
// and keep our own view of it from the ports as the specification states it:
// which channels it owes, which latched and which left. Every published unit
// for W must then carry W's tick, owe nothing at acceptance, list exactly
// the channels that latched, and stream one record per such channel tagged
// with W. W is published at most once.
module lfg_meas_latch_formal
  import lfg_pkg::*;
  import lfg_meas_pkg::*;
#(
    parameter int unsigned IndexW = 5,
    parameter int unsigned TagW   = 4
) (
    input logic              clk,
    input logic              rst_in,
    input logic [IndexW-1:0] watch_in,
    input logic [ SlotW-1:0] watch_slot_in,
    input logic [       1:0] watch_chan_in,
    input logic [  IndexW:0] free_tag,
    input logic              reach_req,
    input logic [  TagW-1:0] reach_tag,
    input logic [       3:0] member_in,
    input logic              halt_valid,
    input logic [ ChanW-1:0] halt_chan,
    input logic              time_lost,
    input logic              latch_valid,
    input logic [ ChanW-1:0] latch_chan,
    input logic [  IndexW:0] latch_index,
    input logic              unit_ready,
    input logic              unit_accept,
    input logic              beat_ready
);

  localparam int unsigned Channels = 4;
  localparam int unsigned RamDepth = EpochSlots * Channels;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned HeaderBeats = 2;

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q && rst_in;

  // Indices and ticks are only compared and copied by the slots, so small
  // values zero-extended to their full width stand for any
  logic [EpochW-1:0] latch_epoch;
  logic [ TickW-1:0] reach_tick;

  assign latch_epoch = EpochW'(latch_index);
  assign reach_tick  = TickW'(reach_tag);

  // Latch records tagged with their epoch
  obs_t latch_obs;

  always_comb begin
    latch_obs                 = '0;
    latch_obs.chan            = latch_chan;
    latch_obs.core.epoch      = latch_epoch;
    latch_obs.core.car_cycles = latch_epoch;
  end

  // Grid abstraction
  logic [IndexW-1:0] next_index_q;
  logic              reach;

  assign reach = reach_req && !time_lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_index_q <= '0;
    end else if (reach) begin
      next_index_q <= next_index_q + 1'b1;
    end
  end

  // Environment. Indices do not wrap within one reset, so at most 31 epochs
  // follow each reset and the ring of eight slots wraps three times. A latch
  // for an epoch comes from the burst that holds the epoch tick, so it never
  // arrives in the cycle in which the writer reaches that tick. A latch and
  // a halt of one channel may meet in one cycle.
  always_comb begin
    if (rst_n) begin
      assume (!(reach && (next_index_q == '1)));
      assume (!(latch_valid && reach && (latch_epoch == EpochW'(next_index_q))));
    end
  end

  // Slots
  logic                  ram_req;
  logic                  ram_we;
  logic [  RamAddrW-1:0] ram_addr;
  logic [   RecordW-1:0] ram_wdata;
  logic [   RecordW-1:0] ram_rdata;
  logic                  unit_valid;
  logic [UnitBeatsW-1:0] unit_beats;
  logic                  beat_valid;
  logic [  AxiDataW-1:0] beat_data;
  logic                  beat_last;
  logic [SlotCountW-1:0] slots_used;

  lfg_meas_slots #(
      .Channels(Channels)
  ) u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .reach        (reach),
      .reach_index  (EpochW'(next_index_q)),
      .reach_tick   (reach_tick),
      .member       (member_in),
      .halt_valid   (halt_valid),
      .halt_chan    (halt_chan),
      .time_lost    (time_lost),
      .latch_valid  (latch_valid),
      .latch_obs    (latch_obs),
      .ram_req      (ram_req),
      .ram_we       (ram_we),
      .ram_addr     (ram_addr),
      .ram_wdata    (ram_wdata),
      .ram_rdata    (ram_rdata),
      .ram_ready    (1'b1),
      .unit_valid   (unit_valid),
      .unit_beats   (unit_beats),
      .unit_ready   (unit_ready),
      .unit_accept  (unit_accept),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat_data    (beat_data),
      .beat_last    (beat_last),
      .published    (),
      .dropped      (),
      .slots_used   (slots_used),
      .publish_pulse(),
      .drop_pulse   ()
  );

  // Slot RAM with a one-cycle read. Only the watched entry, slot S and
  // channel C, is stored. Any other entry reads back as a record of the
  // channel its address names with a free tag.
  typedef struct packed {
    logic [ChanW-1:0]  chan;
    logic [CycleW-1:0] car_cycles;
    rec_type_e         rtype;
  } stored_t;

  logic       [   SlotW-1:0] watch_slot_q;
  logic       [         1:0] watch_chan_q;
  logic       [RamAddrW-1:0] watch_addr;
  stored_t                   entry_q;
  logic                      read_watched_q;
  logic       [         1:0] read_chan_q;
  obs_beat0_t                write_beat;
  obs_beat0_t                read_beat;

  assign watch_addr = {watch_slot_q, watch_chan_q};
  assign write_beat = obs_beat0_t'(ram_wdata[AxiDataW-1:0]);

  always_ff @(posedge clk) begin
    if (ram_req && ram_we && (ram_addr == watch_addr)) begin
      entry_q <= stored_t'{write_beat.chan, write_beat.car_cycles, write_beat.rtype};
    end
    if (ram_req && !ram_we) begin
      read_watched_q <= (ram_addr == watch_addr);
      read_chan_q    <= ram_addr[1:0];
    end
  end

  always_comb begin
    read_beat = '0;
    if (read_watched_q) begin
      read_beat.chan       = entry_q.chan;
      read_beat.car_cycles = entry_q.car_cycles;
      read_beat.rtype      = entry_q.rtype;
    end else begin
      read_beat.chan       = ChanW'(read_chan_q);
      read_beat.car_cycles = CycleW'(free_tag);
      read_beat.rtype      = REC_OBS;
    end
    ram_rdata = {AxiDataW'(0), read_beat};
  end

  // Our view of the watched epoch
  logic [  IndexW-1:0] watch_q;
  logic [   SlotW-1:0] tail_q;
  logic [   SlotW-1:0] w_slot_q;
  logic                w_open_q;
  logic                w_dead_q;
  logic                w_pub_q;
  logic [   TickW-1:0] w_tick_q;
  logic [Channels-1:0] w_owed_q;
  logic [Channels-1:0] w_got_q;
  logic [Channels-1:0] halt_mask;
  logic [Channels-1:0] latch_mask;
  logic [Channels-1:0] w_take;

  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      halt_mask[chan]  = halt_valid && (halt_chan == ChanW'(chan));
      latch_mask[chan] = latch_valid && (latch_chan == ChanW'(chan));
    end
  end

  // A latch counts ahead of a halt of its channel in the same cycle
  assign w_take = (latch_valid && (latch_epoch == EpochW'(watch_q)) && w_open_q && !w_dead_q) ?
      (latch_mask & w_owed_q) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q      <= watch_in;
      watch_slot_q <= watch_slot_in;
      watch_chan_q <= watch_chan_in;
      tail_q       <= '0;
      w_open_q     <= 1'b0;
      w_dead_q     <= 1'b0;
      w_owed_q     <= '0;
      w_got_q      <= '0;
    end else begin
      if (reach && (slots_used != SlotCountW'(EpochSlots))) begin
        tail_q <= tail_q + 1'b1;
      end
      if (reach && (next_index_q == watch_q)) begin
        if (slots_used != SlotCountW'(EpochSlots)) begin
          w_open_q <= 1'b1;
          w_slot_q <= tail_q;
          w_owed_q <= member_in & ~halt_mask;
          w_got_q  <= '0;
          w_tick_q <= reach_tick;
        end else begin
          w_dead_q <= 1'b1;
        end
      end else if (w_open_q && !w_dead_q) begin
        if (time_lost && (w_owed_q != '0)) begin
          w_dead_q <= 1'b1;
        end
        w_owed_q <= w_owed_q & ~w_take & ~halt_mask;
        w_got_q  <= w_got_q | w_take;
      end
    end
  end

  // Published units
  logic                        in_unit_q;
  logic       [UnitBeatsW-1:0] beat_index_q;
  logic       [UnitBeatsW-1:0] unit_total_q;
  logic       [  Channels-1:0] owed_at_accept_q;
  logic                        unit_is_w_q;
  logic       [  Channels-1:0] seen_q;
  logic       [       ChanW:0] last_chan_q;
  logic                        accept;
  logic                        beat_take;
  hdr_beat0_t                  header;
  obs_beat0_t                  record;
  logic       [          95:0] mask;
  logic                        header_is_w;
  logic       [           7:0] got_count;

  assign accept      = unit_valid && unit_ready && unit_accept;
  assign beat_take   = beat_valid && beat_ready;
  assign header      = hdr_beat0_t'(beat_data);
  assign record      = obs_beat0_t'(beat_data);
  assign mask        = beat_data[95:0];
  assign header_is_w = (header.epoch == EpochW'(watch_q));
  assign got_count   = 8'(w_got_q[0]) + 8'(w_got_q[1]) + 8'(w_got_q[2]) + 8'(w_got_q[3]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_unit_q   <= 1'b0;
      unit_is_w_q <= 1'b0;
      w_pub_q     <= 1'b0;
    end else begin
      if (accept) begin
        in_unit_q        <= 1'b1;
        beat_index_q     <= '0;
        unit_total_q     <= unit_beats;
        owed_at_accept_q <= w_owed_q;
        unit_is_w_q      <= 1'b0;
        seen_q           <= '0;
        last_chan_q      <= '0;
      end
      if (beat_take) begin
        beat_index_q <= beat_index_q + 1'b1;
        if (beat_last) begin
          in_unit_q <= 1'b0;
        end
        if (beat_index_q == '0) begin
          unit_is_w_q <= (header.epoch == EpochW'(watch_q));
          if (header.epoch == EpochW'(watch_q)) begin
            w_pub_q <= 1'b1;
          end
        end else if ((beat_index_q >= UnitBeatsW'(HeaderBeats)) && !beat_index_q[0] &&
                     unit_is_w_q && (record.chan < ChanW'(Channels))) begin
          seen_q[record.chan[1:0]] <= 1'b1;
          last_chan_q              <= {1'b0, record.chan} + 1'b1;
        end
      end
    end
  end

  // Offers of the watched epoch, seen at the head slot
  logic [SlotW-1:0] head;
  logic             offer_w;
  logic             w_offered_q;

  assign head    = u_slots.head_q;
  assign offer_w = unit_valid && (u_slots.index_q[head] == EpochW'(watch_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_offered_q <= 1'b0;
    end else if (offer_w && unit_ready) begin
      w_offered_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && offer_w) begin
      assert (w_open_q && !w_dead_q);
      assert (!w_offered_q);
      assert (w_owed_q == '0);
      assert (head == w_slot_q);
      assert (u_slots.tick_q[head] == w_tick_q);
      assert (u_slots.recv_q[head] == w_got_q);
      assert (u_slots.count_q[head] == got_count);
      assert (unit_beats == UnitBeatsW'(HeaderBeats) + UnitBeatsW'({got_count, 1'b0}));
    end
  end

  // Invariants that close the induction: the ring of slots, increasing
  // indices, and the watched slot against our view. A latch taken in our
  // view reaches the slot one cycle later, which w_take_q covers, and so does
  // a halt, which w_halted_q covers.
  logic [Channels-1:0] w_take_q;
  logic [Channels-1:0] w_halted_q;
  logic [   SlotW-1:0] position   [EpochSlots];
  logic                in_ring    [EpochSlots];
  logic                alive;
  logic [   SlotW-1:0] ring_span;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_take_q   <= '0;
      w_halted_q <= '0;
    end else begin
      w_take_q <= w_take;
      w_halted_q <= (w_open_q && !w_dead_q && !(reach && (next_index_q == watch_q))) ?
          (w_owed_q & ~w_take & halt_mask) : '0;
    end
  end

  assign ring_span = u_slots.tail_q - head;
  assign alive = w_open_q && in_ring[w_slot_q] && (u_slots.index_q[w_slot_q] == EpochW'(watch_q));

  always_comb begin
    for (int slot = 0; slot < EpochSlots; slot++) begin
      position[slot] = SlotW'(slot) - head;
      in_ring[slot]  = (SlotCountW'(position[slot]) < slots_used);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (slots_used <= SlotCountW'(EpochSlots));
      assert (ring_span == slots_used[SlotW-1:0]);
      assert (u_slots.tail_q == tail_q);
      assert (u_slots.pub_state_q != 2'd3);
      for (int slot = 0; slot < EpochSlots; slot++) begin
        assert (in_ring[slot] == (u_slots.state_q[slot] != SLOT_FREE));
        if (in_ring[slot]) begin
          assert (u_slots.index_q[slot] < EpochW'(next_index_q));
          assert ((u_slots.owed_q[slot] & u_slots.recv_q[slot]) == '0);
          assert (u_slots.count_q[slot] == 8'(u_slots.recv_q[slot][0]) +
                  8'(u_slots.recv_q[slot][1]) + 8'(u_slots.recv_q[slot][2]) +
                  8'(u_slots.recv_q[slot][3]));
          assert ((u_slots.state_q[slot] != SLOT_DONE) || (u_slots.owed_q[slot] == '0));
          if (u_slots.index_q[slot] == EpochW'(watch_q)) begin
            assert (w_open_q && (w_slot_q == SlotW'(slot)));
          end
          for (int other = 0; other < EpochSlots; other++) begin
            if (in_ring[other] && (position[other] > position[slot])) begin
              assert (u_slots.index_q[other] > u_slots.index_q[slot]);
            end
          end
        end
      end
      if (u_slots.pub_state_q != 2'd0) begin
        assert (slots_used != '0);
        assert (u_slots.state_q[head] == SLOT_DONE);
      end

      // Our view
      assert ((EpochW'(watch_q) < EpochW'(next_index_q)) == (w_open_q || w_dead_q));
      assert ((w_take_q == '0) || (u_slots.lat_valid_q &&
              (u_slots.lat_obs_q.core.epoch == EpochW'(watch_q)) &&
              (w_take_q == (Channels'(1) << u_slots.lat_obs_q.chan[1:0])) &&
              (u_slots.lat_obs_q.chan < ChanW'(Channels))));
      assert ((w_owed_q & w_got_q) == '0);
      assert ((w_owed_q & w_take_q) == '0);
      assert ((w_halted_q & (w_owed_q | w_take_q | w_got_q)) == '0);
      assert ((w_halted_q == '0) || (u_slots.halt_valid_q &&
              (w_halted_q == (Channels'(1) << u_slots.halt_chan_q[1:0])) &&
              (u_slots.halt_chan_q < ChanW'(Channels))));
      assert (!(w_open_q && !w_dead_q && u_slots.halt_valid_q &&
                (u_slots.halt_chan_q < ChanW'(Channels))) ||
              !w_owed_q[u_slots.halt_chan_q[1:0]]);
      assert ((w_take_q & ~w_got_q) == '0);
      assert (!w_offered_q || (w_open_q && !w_dead_q && (w_owed_q == '0) && (w_take_q == '0)));
      if (alive) begin
        assert (u_slots.tick_q[w_slot_q] == w_tick_q);
        if (u_slots.state_q[w_slot_q] == SLOT_OPEN) begin
          assert (!w_dead_q);
          assert (u_slots.owed_q[w_slot_q] == (w_owed_q | w_take_q | w_halted_q));
          assert (u_slots.recv_q[w_slot_q] == (w_got_q & ~w_take_q));
          assert ((u_slots.lat_accept && (u_slots.lat_slot == w_slot_q)) == (w_take_q != '0));
        end
        if (u_slots.state_q[w_slot_q] == SLOT_DONE) begin
          assert (!w_dead_q);
          assert (w_owed_q == '0);
          assert (w_take_q == '0);
          assert (u_slots.recv_q[w_slot_q] == w_got_q);
        end
        if (w_offered_q) begin
          assert ((u_slots.pub_state_q == 2'd2) && (head == w_slot_q));
        end
      end
      if (w_dead_q && alive) begin
        assert (u_slots.state_q[w_slot_q] == SLOT_DROP);
      end
    end
  end
`ifdef STREAM_CHECKS
  // Invariants of the stream: the beat buffer holds the header, then records
  // in ascending channel order behind the channels already streamed and
  // ahead of those still to read, and the watched RAM entry holds the record
  // of its slot's epoch once that channel has latched
  localparam logic [1:0] PubIdle = 2'd0;
  localparam logic [1:0] PubStream = 2'd2;

  logic                                     streaming;
  logic                                     header_phase;
  logic       [           1:0][RecordW-1:0] entry;
  logic       [           1:0]              entry_record;
  obs_beat0_t [           1:0]              entry_beat;
  hdr_beat0_t                               entry_header;
  obs_beat0_t                               write_pending;
  logic       [  Channels-1:0]              unstarted;
  logic       [  Channels-1:0]              recv_head;
  logic       [ RecCountW-1:0]              head_count;
  logic       [  Channels-1:0]              pend;
  logic       [UnitBeatsW-1:0]              pend_count;
  stored_t                                  entry_expected;

  assign streaming = (u_slots.pub_state_q == PubStream);
  assign header_phase = streaming && (beat_index_q < UnitBeatsW'(HeaderBeats));
  assign recv_head = u_slots.recv_q[head];
  assign head_count = u_slots.count_q[head];
  assign pend = u_slots.pend_mask_q;
  assign entry_header = hdr_beat0_t'(entry[0][AxiDataW-1:0]);
  assign write_pending = obs_beat0_t'(u_slots.wr_data_q[AxiDataW-1:0]);
  assign entry_expected = stored_t'{
          ChanW'(watch_chan_q),
          CycleW'(u_slots.index_q[watch_slot_q]),
          REC_OBS
      };

  always_comb begin
    entry[0] = u_slots.fifo_q[u_slots.fifo_rd_q];
    entry[1] = u_slots.fifo_q[!u_slots.fifo_rd_q];
    entry_record[0] = (u_slots.fifo_count_q != '0) && !header_phase;
    entry_record[1] = (u_slots.fifo_count_q == 2'd2);
    entry_beat[0] = obs_beat0_t'(entry[0][AxiDataW-1:0]);
    entry_beat[1] = obs_beat0_t'(entry[1][AxiDataW-1:0]);
    pend_count = UnitBeatsW'(pend[0]) + UnitBeatsW'(pend[1]) + UnitBeatsW'(pend[2]) +
        UnitBeatsW'(pend[3]);
    unstarted = '0;
    if (entry_record[0] && !u_slots.half_q) begin
      unstarted[entry_beat[0].chan[1:0]] = 1'b1;
    end
    if (entry_record[1]) begin
      unstarted[entry_beat[1].chan[1:0]] = 1'b1;
    end
    if (u_slots.rd_pending_q) begin
      unstarted[read_chan_q] = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (in_unit_q == streaming);
      assert (!w_pub_q || w_offered_q);
      if (streaming && (u_slots.index_q[head] == EpochW'(watch_q))) begin
        assert (w_pub_q == (beat_index_q != '0));
        assert (w_offered_q);
        assert (owed_at_accept_q == '0);
      end
      assert (u_slots.fifo_count_q <= 2'd2);
      assert ((u_slots.fifo_wr_q ^ u_slots.fifo_rd_q) == u_slots.fifo_count_q[0]);
      assert (!u_slots.lat_valid_q ||
              (u_slots.lat_obs_q.core.car_cycles == u_slots.lat_obs_q.core.epoch));
      if (!streaming) begin
        assert (u_slots.fifo_count_q == '0);
        assert (!u_slots.half_q);
        assert (!u_slots.rd_pending_q);
      end else begin
        assert (beat_index_q < unit_total_q);
        assert (u_slots.remain_q == unit_total_q - beat_index_q);
        assert (unit_total_q == UnitBeatsW'(HeaderBeats) + UnitBeatsW'({head_count, 1'b0}));
        assert (u_slots.remain_q == UnitBeatsW'({u_slots.fifo_count_q, 1'b0}) +
                UnitBeatsW'({u_slots.rd_pending_q, 1'b0}) + UnitBeatsW'({pend_count, 1'b0}) -
                UnitBeatsW'(u_slots.half_q));
        assert (UnitBeatsW'(u_slots.fifo_count_q) + UnitBeatsW'(u_slots.rd_pending_q) <= 2);
        assert ((pend & ~recv_head) == '0);
        assert (u_slots.half_q == beat_index_q[0]);
        assert (!u_slots.half_q || (u_slots.fifo_count_q != '0));
        assert (!u_slots.wr_valid_q || (u_slots.wr_addr_q[RamAddrW-1:2] != head));
        if (beat_index_q != '0) begin
          assert (unit_is_w_q == (u_slots.index_q[head] == EpochW'(watch_q)));
        end
        if (header_phase) begin
          assert (u_slots.fifo_count_q != '0);
          assert (entry_header.epoch == u_slots.index_q[head]);
          assert (entry_header.tick == u_slots.tick_q[head]);
          assert (entry_header.count == u_slots.count_q[head]);
          assert (entry_header.rtype == REC_HEADER);
          assert (entry[0][AxiDataW+:96] == 96'(recv_head));
          assert (entry[0][RecordW-1:AxiDataW+96] == '0);
          assert (seen_q == '0);
          assert (last_chan_q == '0);
        end else if (unit_is_w_q) begin
          assert (seen_q == (recv_head & ~pend & ~unstarted));
        end
        for (int slot = 0; slot < 2; slot++) begin
          if (entry_record[slot]) begin
            assert (entry_beat[slot].rtype == REC_OBS);
            assert (entry_beat[slot].chan < ChanW'(Channels));
            assert (recv_head[entry_beat[slot].chan[1:0]]);
            assert (!pend[entry_beat[slot].chan[1:0]]);
            assert (!unit_is_w_q || ({1'b0, entry_beat[slot].chan} >= last_chan_q) ||
                    ((slot == 0) && u_slots.half_q));
            if ((head == watch_slot_q) && (entry_beat[slot].chan == ChanW'(watch_chan_q))) begin
              assert (entry_beat[slot].car_cycles == CycleW'(u_slots.index_q[head]));
            end
            for (int chan = 0; chan < Channels; chan++) begin
              if (pend[chan] || (u_slots.rd_pending_q && (read_chan_q == 2'(chan)))) begin
                assert (entry_beat[slot].chan < ChanW'(chan));
              end
            end
          end
        end
        if (entry_record[0] && entry_record[1]) begin
          assert (entry_beat[0].chan < entry_beat[1].chan);
        end
        if (u_slots.rd_pending_q) begin
          assert (recv_head[read_chan_q]);
          assert (!pend[read_chan_q]);
          assert (read_watched_q == ((head == watch_slot_q) && (read_chan_q == watch_chan_q)));
          assert (!unit_is_w_q || ({1'b0, ChanW'(read_chan_q)} >= last_chan_q));
          for (int chan = 0; chan < Channels; chan++) begin
            if (pend[chan]) begin
              assert (read_chan_q < 2'(chan));
            end
          end
        end
        for (int chan = 0; chan < Channels; chan++) begin
          if (unit_is_w_q && (pend[chan] || unstarted[chan])) begin
            assert ({1'b0, ChanW'(chan)} >= last_chan_q);
          end
          if (unit_is_w_q && seen_q[chan]) begin
            assert ({1'b0, ChanW'(chan)} < last_chan_q);
          end
        end
      end

      // Latched records in the RAM
      if (u_slots.wr_valid_q) begin
        assert ((u_slots.state_q[u_slots.wr_addr_q[RamAddrW-1:2]] == SLOT_OPEN) ||
                (u_slots.state_q[u_slots.wr_addr_q[RamAddrW-1:2]] == SLOT_DROP));
        assert (u_slots.recv_q[u_slots.wr_addr_q[RamAddrW-1:2]][u_slots.wr_addr_q[1:0]]);
        assert (write_pending.chan == ChanW'(u_slots.wr_addr_q[1:0]));
        assert (write_pending.car_cycles ==
                CycleW'(u_slots.index_q[u_slots.wr_addr_q[RamAddrW-1:2]]));
        assert (write_pending.rtype == REC_OBS);
      end
      if (((u_slots.state_q[watch_slot_q] == SLOT_OPEN) ||
           (u_slots.state_q[watch_slot_q] == SLOT_DONE)) &&
          u_slots.recv_q[watch_slot_q][watch_chan_q] &&
          !(u_slots.wr_valid_q && (u_slots.wr_addr_q == watch_addr))) begin
        assert (entry_q == entry_expected);
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // Stream framing
      assert (!beat_valid || in_unit_q);
      assert (!(beat_take && in_unit_q) || (beat_last == (beat_index_q + 1'b1 == unit_total_q)));
      assert (!accept || !in_unit_q);

      // Header of the watched epoch
      if (beat_take && in_unit_q && (beat_index_q == '0) && header_is_w) begin
        assert (header.rtype == REC_HEADER);
        assert (w_open_q && !w_dead_q);
        assert (!w_pub_q);
        assert (owed_at_accept_q == '0);
        assert (header.tick == w_tick_q);
        assert (header.count == got_count);
        assert (unit_total_q == UnitBeatsW'(HeaderBeats) + UnitBeatsW'({got_count, 1'b0}));
      end

      // Channel mask of the watched epoch
      if (beat_take && in_unit_q && (beat_index_q == UnitBeatsW'(1)) && unit_is_w_q) begin
        assert (mask == 96'(w_got_q));
        assert (beat_data[AxiDataW-1:96] == '0);
      end

      // Records of the watched epoch
      if (beat_take && in_unit_q && (beat_index_q >= UnitBeatsW'(HeaderBeats)) &&
          !beat_index_q[0] && unit_is_w_q) begin
        assert (record.rtype == REC_OBS);
        if ((w_slot_q == watch_slot_q) && (record.chan == ChanW'(watch_chan_q))) begin
          assert (record.car_cycles == CycleW'(watch_q));
        end
        assert (record.chan < ChanW'(Channels));
        assert ({1'b0, record.chan} >= last_chan_q);
        assert (w_got_q[record.chan[1:0]]);
        assert (!seen_q[record.chan[1:0]]);
      end

      // Every record that latched is streamed
      if (beat_take && in_unit_q && beat_last && unit_is_w_q) begin
        assert (seen_q == w_got_q);
      end
    end
  end

`endif

endmodule

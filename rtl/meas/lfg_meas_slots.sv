// Epoch slots, latch records and the observable stream to the DMA
//
// Eight slots are used as a ring. An epoch takes the next slot when the writer
// reaches its tick, owing a record from every member channel, and latch records
// are written into the slot RAM as they come, never waiting. The oldest slot is
// published once nothing is owed.
module lfg_meas_slots
  import lfg_pkg::*;
  import lfg_meas_pkg::*;
#(
    parameter  int unsigned Channels = NumChannels,
    localparam int unsigned RamDepth = EpochSlots * Channels,
    localparam int unsigned RamAddrW = $clog2(RamDepth)
) (
    input logic clk,
    input logic rst_n,

    // Grid and membership
    input logic                reach,
    input logic [  EpochW-1:0] reach_index,
    input logic [   TickW-1:0] reach_tick,
    input logic [Channels-1:0] member,
    input logic                halt_valid,
    input logic [   ChanW-1:0] halt_chan,
    input logic                time_lost,

    // Latch records
    input logic latch_valid,
    input obs_t latch_obs,

    // Slot RAM
    output logic                ram_req,
    output logic                ram_we,
    output logic [RamAddrW-1:0] ram_addr,
    output logic [ RecordW-1:0] ram_wdata,
    input  logic [ RecordW-1:0] ram_rdata,
    input  logic                ram_ready,

    // Observable ring
    output logic                  unit_valid,
    output logic [UnitBeatsW-1:0] unit_beats,
    input  logic                  unit_ready,
    input  logic                  unit_accept,
    output logic                  beat_valid,
    input  logic                  beat_ready,
    output logic [  AxiDataW-1:0] beat_data,
    output logic                  beat_last,

    // Counters and events
    output logic [          31:0] published,
    output logic [          31:0] dropped,
    output logic [SlotCountW-1:0] slots_used,
    output logic                  publish_pulse,
    output logic                  drop_pulse
);

  localparam int unsigned MaskW = 96;
  localparam int unsigned FifoDepth = 2;
  localparam int unsigned FifoCountW = 2;
  localparam int unsigned HeaderBeats = 2;

  typedef enum logic [1:0] {
    PUB_IDLE   = 2'd0,
    PUB_OFFER  = 2'd1,
    PUB_STREAM = 2'd2
  } pub_state_e;

  // Slot bookkeeping
  slot_state_e [EpochSlots-1:0]                state_q;
  logic        [EpochSlots-1:0][   EpochW-1:0] index_q;
  logic        [EpochSlots-1:0][    TickW-1:0] tick_q;
  logic        [EpochSlots-1:0][ Channels-1:0] owed_q;
  logic        [EpochSlots-1:0][ Channels-1:0] recv_q;
  logic        [EpochSlots-1:0][RecCountW-1:0] count_q;
  logic        [     SlotW-1:0]                head_q;
  logic        [     SlotW-1:0]                tail_q;
  logic        [SlotCountW-1:0]                used_q;
  logic        [          31:0]                published_q;
  logic        [          31:0]                dropped_q;
  logic                                        publish_pulse_q;
  logic                                        drop_pulse_q;

  logic                                        open_take;
  logic                                        open_drop;
  logic                                        free_head;
  logic                                        pub_drop;
  logic        [  Channels-1:0]                halt_hit;
  logic                                        halt_valid_q;
  logic        [     ChanW-1:0]                halt_chan_q;
  logic        [  Channels-1:0]                halt_late;

  // Latch pipeline
  logic                                        lat_valid_q;
  obs_t                                        lat_obs_q;
  logic        [EpochSlots-1:0]                lat_match_q;
  logic        [EpochSlots-1:0][   EpochW-1:0] index_next;
  logic        [EpochSlots-1:0]                lat_hit;
  logic        [EpochSlots-1:0]                lat_owed;
  logic        [     SlotW-1:0]                lat_slot;
  logic                                        lat_in_range;
  logic        [  Channels-1:0]                lat_onehot;
  logic                                        lat_accept;
  logic                                        wr_valid_q;
  logic        [  RamAddrW-1:0]                wr_addr_q;
  logic        [   RecordW-1:0]                wr_data_q;

  // Publisher
  pub_state_e                                  pub_state_q;
  logic        [  Channels-1:0]                pend_mask_q;
  logic        [UnitBeatsW-1:0]                remain_q;
  logic        [   RecordW-1:0]                header;
  hdr_beat0_t                                  header_beat0;
  logic        [     MaskW-1:0]                header_mask;
  logic        [     ChanW-1:0]                next_chan;
  logic        [  Channels-1:0]                next_onehot;
  logic                                        rd_issue;
  logic                                        rd_pending_q;
  logic        [ FifoDepth-1:0][  RecordW-1:0] fifo_q;
  logic                                        fifo_rd_q;
  logic                                        fifo_wr_q;
  logic        [FifoCountW-1:0]                fifo_count_q;
  logic                                        half_q;
  logic                                        fifo_push;
  logic        [   RecordW-1:0]                fifo_push_data;
  logic                                        fifo_pop;
  logic                                        beat_take;

  function automatic logic [RamAddrW-1:0] slot_addr(input logic [SlotW-1:0] slot,
                                                    input logic [ChanW-1:0] chan);
    return RamAddrW'(slot) * RamAddrW'(Channels) + RamAddrW'(chan);
  endfunction

  function automatic logic [RecordW-1:0] observable(input obs_t obs);
    obs_beat0_t beat0;
    obs_beat1_t beat1;
    beat0.car_cycles  = obs.core.car_cycles;
    beat0.car_phase   = obs.core.car_phase;
    beat0.code_frac   = obs.core.code_frac;
    beat0.pscale      = obs.pscale;
    beat0.chip        = obs.core.chip;
    beat0.rsvd0       = 1'b0;
    beat0.chan        = obs.chan;
    beat0.lock        = obs.lock;
    beat0.rtype       = REC_OBS;
    beat1.cn0         = obs.cn0;
    beat1.prompt_q    = obs.prompt_q;
    beat1.prompt_i    = obs.prompt_i;
    beat1.car_fw      = obs.core.car_fw;
    beat1.slips       = obs.slips;
    beat1.code_period = obs.core.code_period[15:0];
    return {beat1, beat0};
  endfunction

  // Halts
  // A halt leaves the open slots one cycle late, in step with the latch
  // lookup, so a latch from the same cycle still finds its channel owed and
  // is kept. An epoch opening in the halt cycle leaves the channel out at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halt_valid_q <= 1'b0;
    end else begin
      halt_valid_q <= halt_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (halt_valid) begin
      halt_chan_q <= halt_chan;
    end
  end

  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      halt_hit[chan]  = halt_valid && (halt_chan == ChanW'(chan));
      halt_late[chan] = halt_valid_q && (halt_chan_q == ChanW'(chan));
    end
  end

  // Opening
  assign open_take = reach && (used_q != SlotCountW'(EpochSlots));
  assign open_drop = reach && (used_q == SlotCountW'(EpochSlots));

  // Latch lookup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lat_valid_q <= 1'b0;
    end else begin
      lat_valid_q <= latch_valid;
    end
  end

  // The epoch compare and the channel decode are made as the record
  // arrives, against the slot index as it will stand in the lookup cycle
  always_comb begin
    for (int slot = 0; slot < EpochSlots; slot++) begin
      index_next[slot] = (open_take && (tail_q == SlotW'(slot))) ? reach_index : index_q[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (latch_valid) begin
      lat_obs_q <= latch_obs;
      for (int slot = 0; slot < EpochSlots; slot++) begin
        lat_match_q[slot] <= (index_next[slot] == latch_obs.core.epoch);
      end
      lat_in_range <= (latch_obs.chan < ChanW'(Channels));
      for (int chan = 0; chan < Channels; chan++) begin
        lat_onehot[chan] <= (latch_obs.chan == ChanW'(chan));
      end
    end
  end

  always_comb begin
    lat_slot = '0;
    for (int slot = 0; slot < EpochSlots; slot++) begin
      lat_hit[slot] = (state_q[slot] == SLOT_OPEN) && lat_match_q[slot];
      if (lat_hit[slot]) begin
        lat_slot = SlotW'(slot);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < EpochSlots; slot++) begin
      lat_owed[slot] = (owed_q[slot] & lat_onehot) != '0;
    end
  end

  assign lat_accept = lat_valid_q && (|lat_hit) && lat_in_range && lat_owed[lat_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= lat_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (lat_accept) begin
      wr_addr_q <= slot_addr(lat_slot, lat_obs_q.chan);
      wr_data_q <= observable(lat_obs_q);
    end
  end

  // Slot states and masks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {EpochSlots{SLOT_FREE}};
      owed_q  <= '0;
      recv_q  <= '0;
      count_q <= '0;
    end else begin
      for (int slot = 0; slot < EpochSlots; slot++) begin
        if (open_take && (tail_q == SlotW'(slot))) begin
          state_q[slot] <= SLOT_OPEN;
          owed_q[slot]  <= member & ~halt_hit;
          recv_q[slot]  <= '0;
          count_q[slot] <= '0;
        end else if (free_head && (head_q == SlotW'(slot))) begin
          state_q[slot] <= SLOT_FREE;
        end else if (state_q[slot] == SLOT_OPEN) begin
          owed_q[slot] <= owed_q[slot] & ~halt_late;
          if (lat_accept && (lat_slot == SlotW'(slot))) begin
            owed_q[slot]  <= owed_q[slot] & ~halt_late & ~lat_onehot;
            recv_q[slot]  <= recv_q[slot] | lat_onehot;
            count_q[slot] <= count_q[slot] + 1'b1;
          end
          if (time_lost) begin
            state_q[slot] <= SLOT_DROP;
          end else if (owed_q[slot] == '0) begin
            state_q[slot] <= SLOT_DONE;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_take) begin
      index_q[tail_q] <= reach_index;
      tick_q[tail_q]  <= reach_tick;
    end
  end

  // Ring pointers and counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q          <= '0;
      tail_q          <= '0;
      used_q          <= '0;
      published_q     <= '0;
      dropped_q       <= '0;
      publish_pulse_q <= 1'b0;
      drop_pulse_q    <= 1'b0;
    end else begin
      if (open_take) begin
        tail_q <= tail_q + 1'b1;
      end
      if (free_head) begin
        head_q <= head_q + 1'b1;
      end
      used_q <= used_q + SlotCountW'(open_take) - SlotCountW'(free_head);
      dropped_q <= dropped_q + 32'(open_drop) + 32'(pub_drop);
      publish_pulse_q <= (pub_state_q == PUB_OFFER) && unit_ready && unit_accept;
      drop_pulse_q <= open_drop || pub_drop;
      if ((pub_state_q == PUB_OFFER) && unit_ready && unit_accept) begin
        published_q <= published_q + 1'b1;
      end
    end
  end

  // Publisher. The whole epoch is offered to the DMA as one unit, then the
  // header and the records stream out.
  always_comb begin
    free_head = 1'b0;
    pub_drop  = 1'b0;
    unique case (pub_state_q)
      PUB_IDLE: begin
        if ((used_q != '0) && (state_q[head_q] == SLOT_DROP)) begin
          free_head = 1'b1;
          pub_drop  = 1'b1;
        end
      end
      PUB_OFFER: begin
        if (unit_ready && !unit_accept) begin
          free_head = 1'b1;
          pub_drop  = 1'b1;
        end
      end
      PUB_STREAM: free_head = beat_take && (remain_q == UnitBeatsW'(1));
      default: ;
    endcase
  end

  always_comb begin
    header_beat0.drops = dropped_q;
    header_beat0.epoch = index_q[head_q];
    header_beat0.tick  = tick_q[head_q];
    header_beat0.rsvd  = '0;
    header_beat0.count = count_q[head_q];
    header_beat0.rtype = REC_HEADER;
    header_mask        = MaskW'(recv_q[head_q]);
    header             = {32'h0, header_mask, header_beat0};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pub_state_q <= PUB_IDLE;
      remain_q    <= '0;
    end else begin
      unique case (pub_state_q)
        PUB_IDLE: begin
          if ((used_q != '0) && (state_q[head_q] == SLOT_DONE)) begin
            pub_state_q <= PUB_OFFER;
          end
        end
        PUB_OFFER: begin
          if (unit_ready) begin
            pub_state_q <= unit_accept ? PUB_STREAM : PUB_IDLE;
            remain_q    <= unit_beats;
          end
        end
        PUB_STREAM: begin
          if (beat_take) begin
            remain_q <= remain_q - 1'b1;
            if (remain_q == UnitBeatsW'(1)) begin
              pub_state_q <= PUB_IDLE;
            end
          end
        end
        default: pub_state_q <= PUB_IDLE;
      endcase
    end
  end

  // Record reads in ascending channel order, whenever no latch write needs the
  // port
  always_comb begin
    next_chan = '0;
    for (int chan = Channels - 1; chan >= 0; chan--) begin
      if (pend_mask_q[chan]) begin
        next_chan = ChanW'(chan);
      end
    end
    for (int chan = 0; chan < Channels; chan++) begin
      next_onehot[chan] = (next_chan == ChanW'(chan));
    end
  end

  assign rd_issue = (pub_state_q == PUB_STREAM) && (pend_mask_q != '0) && !wr_valid_q && ram_ready &&
      ((fifo_count_q + FifoCountW'(rd_pending_q)) < FifoCountW'(FifoDepth));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pending_q <= 1'b0;
      pend_mask_q  <= '0;
    end else begin
      rd_pending_q <= rd_issue;
      if ((pub_state_q == PUB_OFFER) && unit_ready && unit_accept) begin
        pend_mask_q <= recv_q[head_q];
      end else if (rd_issue) begin
        pend_mask_q <= pend_mask_q & ~next_onehot;
      end
    end
  end

  // Beat buffer
  assign fifo_push = ((pub_state_q == PUB_OFFER) && unit_ready && unit_accept) || rd_pending_q;
  assign fifo_push_data = rd_pending_q ? ram_rdata : header;
  assign beat_take = beat_valid && beat_ready;
  assign fifo_pop = beat_take && half_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_rd_q    <= 1'b0;
      fifo_wr_q    <= 1'b0;
      fifo_count_q <= '0;
      half_q       <= 1'b0;
    end else begin
      if (fifo_push) begin
        fifo_wr_q <= !fifo_wr_q;
      end
      if (fifo_pop) begin
        fifo_rd_q <= !fifo_rd_q;
      end
      if (beat_take) begin
        half_q <= !half_q;
      end
      fifo_count_q <= fifo_count_q + FifoCountW'(fifo_push) - FifoCountW'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[fifo_wr_q] <= fifo_push_data;
    end
  end

  // Ports
  assign ram_req = wr_valid_q || rd_issue;
  assign ram_we = wr_valid_q;
  assign ram_addr = wr_valid_q ? wr_addr_q : slot_addr(head_q, next_chan);
  assign ram_wdata = wr_data_q;

  assign unit_valid = (pub_state_q == PUB_OFFER);
  assign unit_beats = UnitBeatsW'(HeaderBeats) + UnitBeatsW'({count_q[head_q], 1'b0});
  assign beat_valid = (pub_state_q == PUB_STREAM) && (fifo_count_q != '0);
  assign beat_data  = half_q ? fifo_q[fifo_rd_q][AxiDataW+:AxiDataW] : fifo_q[fifo_rd_q][0+:AxiDataW];
  assign beat_last = (remain_q == UnitBeatsW'(1));

  assign published = published_q;
  assign dropped = dropped_q;
  assign slots_used = used_q;
  assign publish_pulse = publish_pulse_q;
  assign drop_pulse = drop_pulse_q;

endmodule

// Assertions on the DMA ports and its unit bookkeeping, bound into lfg_dma
module lfg_dma_checker
  import lfg_pkg::*;
  import lfg_dma_pkg::*;
#(
    parameter int unsigned StageDepth = StageDepthDefault
) (
    input logic clk,
    input logic rst_n,

    // AXI
    input logic [    AxiIdW-1:0] awid,
    input logic [  AxiAddrW-1:0] awaddr,
    input logic [   AxiLenW-1:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic [           3:0] awcache,
    input logic [           2:0] awprot,
    input logic                  awvalid,
    input logic                  awready,
    input logic [  AxiDataW-1:0] wdata,
    input logic [AxiDataW/8-1:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  bvalid,
    input logic                  bready,
    input logic                  reg_ack,

    // Producers, one bit or field per ring
    input logic [NumRings-1:0] unit_valid,
    input logic [NumRings-1:0][UnitBeatsW-1:0] unit_beats,
    input logic [NumRings-1:0] unit_ready,
    input logic [NumRings-1:0] unit_accept,
    input logic [NumRings-1:0] beat_valid,
    input logic [NumRings-1:0] beat_ready,
    input logic [NumRings-1:0][AxiDataW-1:0] beat_data,
    input logic [NumRings-1:0] beat_last,

    // Ring internals
    input logic [NumRings-1:0] pub_event,
    input logic [NumRings-1:0] err_event,
    input logic [NumRings-1:0][InflightW-1:0] inflight,
    input logic [NumRings-1:0][RingPtrW-1:0] wr_ptr,
    input logic [NumRings-1:0][RingPtrW-1:0] pub_end,
    input logic [NumRings-1:0][RingSizeW-1:0] size,
    input logic [NumRings-1:0][$clog2(StageDepth):0] stage_wr,
    input logic [NumRings-1:0][$clog2(StageDepth):0] stage_issue,
    input logic [NumRings-1:0][$clog2(StageDepth):0] stage_rd,
    input logic [NumRings-1:0] enable,
    input logic [NumRings-1:0][RingPtrW-1:0] rd_ptr,
    input logic [NumRings-1:0][RingPtrW-1:0] res_ptr,
    input logic [NumRings-1:0][RegW-1:0] drops,

    // Interrupt set pulses
    input logic [NumRings-1:0] ring_published,
    input logic [NumRings-1:0] ring_threshold,
    input logic [NumRings-1:0] ring_dropped,
    input logic [NumRings-1:0] ring_axi_err,

    // Address arbitration
    input logic [NumRings-1:0] aw_request,
    input logic [NumRings-1:0] aw_grant
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned StagePtrW = $clog2(StageDepth) + 1;

  // Checks start once reset is a known high, so an unknown reset at time zero fires none
  logic live;
  assign live = rst_n === 1'b1;

  // Reset closes every port
  property p_closed_after_reset;
    @(posedge clk) !rst_n |=> !awvalid && !wvalid && !bready && !reg_ack &&
        (unit_ready == '0) && (beat_ready == '0);
  endproperty
  a_closed_after_reset :
  assert property (p_closed_after_reset);

  // Response channel open from the first edge out of reset. The rule waits for a
  // reset seen low, since a two-state run may start with the reset high and the
  // register low. The initial value is for simulation only.
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen_q <= 1'b1;
    end
  end

  a_bready_after_reset :
  assert property (@(posedge clk) reset_seen_q && $past(rst_n) === 1'b1 |-> bready);

  // Reset forgets every unit and raises no pulse for them
  a_rings_cleared :
  assert property (@(posedge clk) !rst_n |=> (enable == '0) && (size == '0) &&
      (wr_ptr == '0) && (rd_ptr == '0) && (res_ptr == '0) && (drops == '0) &&
      (inflight == '0) && (stage_wr == stage_rd) && (stage_issue == stage_rd) &&
      (ring_published == '0) && (ring_threshold == '0) && (ring_dropped == '0) &&
      (ring_axi_err == '0));

  // No burst before software enables a ring again
  logic enabled_since_reset;

  always_ff @(posedge clk) begin
    if (!live) begin
      enabled_since_reset <= 1'b0;
    end else if (enable != '0) begin
      enabled_since_reset <= 1'b1;
    end
  end

  a_quiet_until_enabled :
  assert property (@(posedge clk) disable iff (!live) awvalid || wvalid |-> enabled_since_reset);

  // Write address channel
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!live) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ));
  a_aw_fields :
  assert property (@(posedge clk) disable iff (!live)
      awvalid |-> (awid == '0) && (awsize == AxiSizeBeat) && (awburst == AxiBurstIncr) &&
      (awlen < AxiLenW'(MaxBurstBeats)) && (awaddr[BeatBytesW-1:0] == '0));
  a_aw_page :
  assert property (@(posedge clk) disable iff (!live)
      awvalid |-> 32'(awaddr[11:0]) + (32'(awlen) + 1) * BeatBytes <= PageBytes);

  // Write data channel
  a_w_stable :
  assert property (@(posedge clk) disable iff (!live) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));
  a_w_strobes :
  assert property (@(posedge clk) disable iff (!live) wvalid |-> (wstrb == '1));

  // Burst lengths on the two channels match in order, so wlast is on the last beat
  int unsigned aw_lens[$];
  int unsigned w_lens[$];
  int unsigned w_count;
  int unsigned outstanding;

  always @(posedge clk) begin
    if (!live) begin
      aw_lens.delete();
      w_lens.delete();
      w_count = 0;
      outstanding = 0;
    end else begin
      if (awvalid && awready) begin
        aw_lens.push_back(int'(awlen) + 1);
        outstanding++;
      end
      if (wvalid && wready) begin
        w_count++;
        if (wlast) begin
          w_lens.push_back(w_count);
          w_count = 0;
        end
        a_w_burst_length :
        assert (w_count <= MaxBurstBeats)
        else $error("W burst longer than %0d beats", MaxBurstBeats);
      end
      while (aw_lens.size() != 0 && w_lens.size() != 0) begin
        a_wlast :
        assert (aw_lens[0] == w_lens[0])
        else $error("W burst of %0d beats for an address of %0d", w_lens[0], aw_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
      if (bvalid && bready) begin
        a_b_expected :
        assert (outstanding != 0)
        else $error("write response with no burst outstanding");
        outstanding--;
      end
      a_outstanding :
      assert (outstanding <= MaxOutstanding)
      else $error("%0d bursts outstanding", outstanding);
    end
  end

  // A ring with a burst ready is passed over at most once by each other ring
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_fair
    int unsigned passed;

    always_ff @(posedge clk) begin
      if (!live || aw_grant[ring] || !aw_request[ring]) begin
        passed <= 0;
      end else if (aw_grant != '0) begin
        passed <= passed + 1;
      end
    end

    a_round_robin :
    assert property (@(posedge clk) disable iff (!live) passed < NumRings);
  end

  // Record streams and bookkeeping, per ring
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    logic                             in_unit;
    logic            [UnitBeatsW-1:0] beats_left;
    int unsigned                      unit_sizes      [$];
    longint unsigned                  accepted_units;
    longint unsigned                  published_units;
    longint unsigned                  error_units;

    a_ready_offered :
    assert property (@(posedge clk) disable iff (!live) unit_ready[ring] |-> unit_valid[ring]);
    a_offer_held :
    assert property (@(posedge clk) disable iff (!live)
        unit_valid[ring] && !unit_ready[ring] |=> unit_valid[ring] &&
        $stable(
        unit_beats[ring]
    ));
    a_beat_held :
    assert property (@(posedge clk) disable iff (!live)
        beat_valid[ring] && !beat_ready[ring] |=> beat_valid[ring] &&
        $stable(
        {beat_data[ring], beat_last[ring]}
    ));
    a_beat_in_unit :
    assert property (@(posedge clk) disable iff (!live) beat_valid[ring] |-> in_unit);
    a_offer_between_units :
    assert property (@(posedge clk) disable iff (!live) unit_valid[ring] |-> !in_unit);
    a_last_beat :
    assert property (@(posedge clk) disable iff (!live)
        beat_valid[ring] && beat_ready[ring] |-> beat_last[ring] == (beats_left == 1));

    // Staging pointers keep their order and the RAM never overflows
    a_stage_order :
    assert property (@(posedge clk) disable iff (!live)
        (StagePtrW'(stage_issue[ring] - stage_rd[ring]) <=
         StagePtrW'(stage_wr[ring] - stage_rd[ring])) &&
        (StagePtrW'(stage_wr[ring] - stage_rd[ring]) <= StagePtrW'(StageDepth)));

    // Snapshot and acquisition units have staging room from the start
    if (ring != RING_OBS) begin : g_whole
      a_never_stalls :
      assert property (@(posedge clk) disable iff (!live)
          in_unit && beat_valid[ring] |-> beat_ready[ring]);
    end

    always_ff @(posedge clk) begin
      if (!live) begin
        in_unit    <= 1'b0;
        beats_left <= '0;
      end else if (unit_valid[ring] && unit_ready[ring] && unit_accept[ring]) begin
        in_unit    <= 1'b1;
        beats_left <= unit_beats[ring];
      end else if (beat_valid[ring] && beat_ready[ring]) begin
        beats_left <= beats_left - 1'b1;
        in_unit    <= beats_left != 1;
      end
    end

    // Every accepted unit is published once, with exactly its size, or
    // dropped once by an error
    always @(posedge clk) begin
      if (!live) begin
        unit_sizes.delete();
        accepted_units  = 0;
        published_units = 0;
        error_units     = 0;
      end else begin
        a_no_loss :
        assert (accepted_units == published_units + error_units + inflight[ring])
        else
          $error(
              "ring %0d: %0d accepted, %0d published, %0d dropped by errors, %0d in flight",
              ring,
              accepted_units,
              published_units,
              error_units,
              inflight[ring]
          );
        if (err_event[ring]) begin
          a_error_count :
          assert (unit_sizes.size() == inflight[ring])
          else
            $error(
                "ring %0d: error drops %0d unit_sizes, %0d tracked",
                ring,
                inflight[ring],
                unit_sizes.size()
            );
          error_units += inflight[ring];
          unit_sizes.delete();
        end else if (pub_event[ring]) begin
          a_publish_one :
          assert (unit_sizes.size() != 0)
          else $error("ring %0d: publish with no unit in flight", ring);
          if (unit_sizes.size() != 0) begin
            longint unsigned step;
            step = (longint'(wr_ptr[ring]) + longint'(unit_sizes[0]) * BeatBytes) %
                longint'(size[ring]);
            a_publish_size :
            assert (step == longint'(pub_end[ring]))
            else
              $error(
                  "ring %0d: publish moves WR_PTR 0x%0h to 0x%0h, unit needs 0x%0h",
                  ring,
                  wr_ptr[ring],
                  pub_end[ring],
                  step
              );
            void'(unit_sizes.pop_front());
          end
          published_units++;
        end
        if (unit_valid[ring] && unit_ready[ring] && unit_accept[ring]) begin
          unit_sizes.push_back(unit_beats[ring]);
          accepted_units++;
        end
      end
    end
  end

  // Cover points
  logic [NumRings-1:0] dropped;

  assign dropped = unit_valid & unit_ready & ~unit_accept;

  c_drop_obs :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) dropped[RING_OBS]);
  c_drop_snap :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) dropped[RING_SNAP]);
  c_drop_acq :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) dropped[RING_ACQ]);
  c_error_response :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) err_event != '0);

endmodule

// Formal harness of the DMA at a staging depth of 4, with all three rings
//
// The harness sets up the rings through the register bus and then lets the
// solver choose every producer and AXI slave move. Each beat carries its ring
// and a 4-bit unit tag, so the beats of one chosen unit can be counted on the
// write data channel.
module lfg_dma_formal
  import lfg_pkg::*;
  import lfg_dma_pkg::*;
(
    input logic clk,

    // Producer moves
    input logic [NumRings-1:0] any_offer,
    input logic [NumRings-1:0][1:0] any_beats,
    input logic [NumRings-1:0] any_beat,

    // Slave moves
    input logic [RingSelW-1:0] any_ring,
    input logic [         3:0] any_tag,
    input logic                any_awready,
    input logic                any_wready,
    input logic                any_bvalid,
    input logic [         1:0] any_bresp
);

  localparam int unsigned StageDepth = 4;
  localparam int unsigned SetupSteps = 7;
  localparam int unsigned TagW = 4;
  localparam int unsigned TrackDepth = 4;
  localparam int unsigned BeatBytes = AxiDataW / 8;

  // The chosen unit is picked freely during reset and then held
  logic [RingSelW-1:0] chosen_ring;
  logic [TagW-1:0] chosen_tag;

  // Reset for the first two cycles
  logic [1:0] reset_count = '0;
  logic rst_n;
  logic past_live = 1'b0;

  assign rst_n = reset_count == 2'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_count <= reset_count + 1'b1;
      chosen_ring <= any_ring;
      chosen_tag  <= any_tag;
    end
    past_live <= rst_n;
  end

  lfg_rec_if rec_obs ();
  lfg_rec_if rec_snap ();
  lfg_rec_if rec_acq ();
  lfg_reg_if reg_bus ();

  logic [    AxiIdW-1:0] awid;
  logic [  AxiAddrW-1:0] awaddr;
  logic [   AxiLenW-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  awvalid;
  logic                  awready;
  logic [  AxiDataW-1:0] wdata;
  logic [AxiDataW/8-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready;
  logic [  NumRings-1:0] ring_published;
  logic [  NumRings-1:0] ring_threshold;
  logic [  NumRings-1:0] ring_dropped;
  logic [  NumRings-1:0] ring_axi_err;

  lfg_dma #(
      .StageDepth(StageDepth)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_obs       (rec_obs),
      .rec_snap      (rec_snap),
      .rec_acq       (rec_acq),
      .awid          (awid),
      .awaddr        (awaddr),
      .awlen         (awlen),
      .awsize        (awsize),
      .awburst       (awburst),
      .awcache       (awcache),
      .awprot        (awprot),
      .awvalid       (awvalid),
      .awready       (awready),
      .wdata         (wdata),
      .wstrb         (wstrb),
      .wlast         (wlast),
      .wvalid        (wvalid),
      .wready        (wready),
      .bid           ('0),
      .bresp         (bresp),
      .bvalid        (bvalid),
      .bready        (bready),
      .reg_bus       (reg_bus),
      .ring_published(ring_published),
      .ring_threshold(ring_threshold),
      .ring_dropped  (ring_dropped),
      .ring_axi_err  (ring_axi_err)
  );

  // Ring set-up. Ring 0 holds 96 bytes at 0xfd0, across the page at 0x1000,
  // so a unit of four beats at the base is split there. Rings 1 and 2 keep
  // their base of zero and hold 64 and 80 bytes, so their units wrap at
  // other points.
  logic [2:0] setup_step;
  logic [ApbAddrW-1:0] setup_addr;
  logic [RegW-1:0] setup_data;

  always_comb begin
    case (setup_step)
      3'd0: begin
        setup_addr = ApbAddrW'('h300);
        setup_data = 32'h0fd0;
      end
      3'd1: begin
        setup_addr = ApbAddrW'('h308);
        setup_data = 32'd96;
      end
      3'd2: begin
        setup_addr = ApbAddrW'('h314);
        setup_data = 32'd1;
      end
      3'd3: begin
        setup_addr = ApbAddrW'('h348);
        setup_data = 32'd64;
      end
      3'd4: begin
        setup_addr = ApbAddrW'('h354);
        setup_data = 32'd1;
      end
      3'd5: begin
        setup_addr = ApbAddrW'('h388);
        setup_data = 32'd80;
      end
      default: begin
        setup_addr = ApbAddrW'('h394);
        setup_data = 32'd1;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_step <= '0;
    end else if (reg_bus.ack) begin
      setup_step <= setup_step + 1'b1;
    end
  end

  assign reg_bus.req   = rst_n && (setup_step < 3'(SetupSteps)) && !reg_bus.ack;
  assign reg_bus.write = 1'b1;
  assign reg_bus.addr  = setup_addr;
  assign reg_bus.wdata = setup_data;
  assign reg_bus.wstrb = '1;

  // Producers
  logic [NumRings-1:0] unit_valid;
  logic [NumRings-1:0][UnitBeatsW-1:0] unit_beats;
  logic [NumRings-1:0] unit_ready;
  logic [NumRings-1:0] unit_accept;
  logic [NumRings-1:0] beat_valid;
  logic [NumRings-1:0] beat_ready;
  logic [NumRings-1:0] beat_last;
  logic [NumRings-1:0] streaming;
  logic [NumRings-1:0][UnitBeatsW-1:0] beats_left;
  logic [NumRings-1:0][TagW-1:0] accepted_tag;
  logic [NumRings-1:0][AxiDataW-1:0] beat_data;

  assign rec_obs.unit_valid = unit_valid[RING_OBS];
  assign rec_obs.unit_beats = unit_beats[RING_OBS];
  assign rec_obs.beat_valid = beat_valid[RING_OBS];
  assign rec_obs.beat_data = beat_data[RING_OBS];
  assign rec_obs.beat_last = beat_last[RING_OBS];
  assign unit_ready[RING_OBS] = rec_obs.unit_ready;
  assign unit_accept[RING_OBS] = rec_obs.unit_accept;
  assign beat_ready[RING_OBS] = rec_obs.beat_ready;

  assign rec_snap.unit_valid = unit_valid[RING_SNAP];
  assign rec_snap.unit_beats = unit_beats[RING_SNAP];
  assign rec_snap.beat_valid = beat_valid[RING_SNAP];
  assign rec_snap.beat_data = beat_data[RING_SNAP];
  assign rec_snap.beat_last = beat_last[RING_SNAP];
  assign unit_ready[RING_SNAP] = rec_snap.unit_ready;
  assign unit_accept[RING_SNAP] = rec_snap.unit_accept;
  assign beat_ready[RING_SNAP] = rec_snap.beat_ready;

  assign rec_acq.unit_valid = unit_valid[RING_ACQ];
  assign rec_acq.unit_beats = unit_beats[RING_ACQ];
  assign rec_acq.beat_valid = beat_valid[RING_ACQ];
  assign rec_acq.beat_data = beat_data[RING_ACQ];
  assign rec_acq.beat_last = beat_last[RING_ACQ];
  assign unit_ready[RING_ACQ] = rec_acq.unit_ready;
  assign unit_accept[RING_ACQ] = rec_acq.unit_accept;
  assign beat_ready[RING_ACQ] = rec_acq.beat_ready;

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_src
    logic [TagW-1:0] stream_tag;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        unit_valid[ring]   <= 1'b0;
        unit_beats[ring]   <= '0;
        beat_valid[ring]   <= 1'b0;
        streaming[ring]    <= 1'b0;
        beats_left[ring]   <= '0;
        accepted_tag[ring] <= '0;
        stream_tag         <= '0;
      end else if (unit_valid[ring]) begin
        if (unit_ready[ring]) begin
          unit_valid[ring] <= 1'b0;
          if (unit_accept[ring]) begin
            streaming[ring]    <= 1'b1;
            beats_left[ring]   <= unit_beats[ring];
            stream_tag         <= accepted_tag[ring];
            accepted_tag[ring] <= accepted_tag[ring] + 1'b1;
          end
        end
      end else if (streaming[ring]) begin
        if (beat_valid[ring] && beat_ready[ring]) begin
          beats_left[ring] <= beats_left[ring] - 1'b1;
          if (beats_left[ring] == UnitBeatsW'(1)) begin
            streaming[ring]  <= 1'b0;
            beat_valid[ring] <= 1'b0;
          end else begin
            beat_valid[ring] <= any_beat[ring];
          end
        end else if (!beat_valid[ring]) begin
          beat_valid[ring] <= any_beat[ring];
        end
      end else if (any_offer[ring]) begin
        unit_valid[ring] <= 1'b1;
        unit_beats[ring] <= UnitBeatsW'(any_beats[ring]) + 1'b1;
      end
    end

    assign beat_last[ring] = beats_left[ring] == UnitBeatsW'(1);
    assign beat_data[ring] = {{(AxiDataW - TagW - RingSelW) {1'b0}}, RingSelW'(ring), stream_tag};
  end

  // Slave: responses only for bursts whose data is complete
  logic [4:0] data_done;
  logic [4:0] answered;
  logic [4:0] addressed;

  logic response_due;

  assign response_due = (data_done != answered) && (addressed != answered);
  assign awready = any_awready;
  assign wready = any_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_done <= '0;
      answered  <= '0;
      addressed <= '0;
      bvalid    <= 1'b0;
      bresp     <= 2'b00;
    end else begin
      if (awvalid && awready) begin
        addressed <= addressed + 1'b1;
      end
      if (wvalid && wready && wlast) begin
        data_done <= data_done + 1'b1;
      end
      if (bvalid && bready) begin
        bvalid   <= 1'b0;
        answered <= answered + 1'b1;
      end else if (!bvalid && any_bvalid && response_due) begin
        bvalid <= 1'b1;
        bresp  <= any_bresp;
      end
    end
  end

  // Properties, one lfg_dma_formal_ring per ring
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_prop
    lfg_dma_formal_ring #(
        .Ring      (ring),
        .TagW      (TagW),
        .TrackDepth(TrackDepth)
    ) u_prop (
        .clk         (clk),
        .live        (past_live && rst_n),
        .accept      (unit_valid[ring] && unit_ready[ring] && unit_accept[ring]),
        .accept_tag  (accepted_tag[ring]),
        .accept_beats(unit_beats[ring]),
        .pub_event   (g_events[ring].pub_event),
        .err_event   (g_events[ring].err_event),
        .inflight    (g_events[ring].inflight),
        .wr_ptr      (g_events[ring].wr_ptr),
        .pub_end     (g_events[ring].pub_end),
        .size        (g_events[ring].size),
        .w_beat      (wvalid && wready && (wdata[TagW+:RingSelW] == RingSelW'(ring))),
        .w_tag       (wdata[TagW-1:0]),
        .chosen      (chosen_ring == RingSelW'(ring)),
        .chosen_tag  (chosen_tag)
    );
  end

  // Ring internals by name
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_events
    logic pub_event;
    logic err_event;
    logic [InflightW-1:0] inflight;
    logic [RingPtrW-1:0] wr_ptr;
    logic [RingPtrW-1:0] pub_end;
    logic [RingSizeW-1:0] size;
    if (ring == RING_OBS) begin : g_obs
      assign pub_event = u_dut.u_ring_obs.pub_event;
      assign err_event = u_dut.u_ring_obs.err_event;
      assign inflight  = u_dut.u_ring_obs.inflight;
      assign wr_ptr    = u_dut.u_ring_obs.wr_ptr;
      assign pub_end   = u_dut.u_ring_obs.resp_end;
      assign size      = u_dut.u_ring_obs.size;
    end else if (ring == RING_SNAP) begin : g_snap
      assign pub_event = u_dut.u_ring_snap.pub_event;
      assign err_event = u_dut.u_ring_snap.err_event;
      assign inflight  = u_dut.u_ring_snap.inflight;
      assign wr_ptr    = u_dut.u_ring_snap.wr_ptr;
      assign pub_end   = u_dut.u_ring_snap.resp_end;
      assign size      = u_dut.u_ring_snap.size;
    end else begin : g_acq
      assign pub_event = u_dut.u_ring_acq.pub_event;
      assign err_event = u_dut.u_ring_acq.err_event;
      assign inflight  = u_dut.u_ring_acq.inflight;
      assign wr_ptr    = u_dut.u_ring_acq.wr_ptr;
      assign pub_end   = u_dut.u_ring_acq.resp_end;
      assign size      = u_dut.u_ring_acq.size;
    end
  end

  // AXI rules that the no-loss argument rests on
  logic [4:0] outstanding;
  assign outstanding = addressed - answered;

  always_ff @(posedge clk) begin
    if (past_live && rst_n) begin
      assert (outstanding <= 5'(MaxOutstanding));
      if (awvalid) begin
        assert (32'(awaddr[11:0]) + (32'(awlen) + 1) * BeatBytes <= 4096);
        assert (awlen < AxiLenW'(MaxBurstBeats));
      end
      cover (awvalid && awaddr == AxiAddrW'('h1000));
    end
  end

endmodule

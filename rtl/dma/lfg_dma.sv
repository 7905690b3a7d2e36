// Record DMA: three rings written through one AXI4 write master
//
// Each ring admits whole units from its producer, stages their beats and plans
// bursts. A round-robin arbiter moves one planned burst at a time onto the
// address channel, with up to eight bursts in flight on ID 0.
module lfg_dma
  import lfg_pkg::*;
  import lfg_dma_pkg::*;
#(
    parameter int unsigned StageDepth = StageDepthDefault
) (
    input logic clk,
    input logic rst_n,

    lfg_rec_if.dma rec_obs,
    lfg_rec_if.dma rec_snap,
    lfg_rec_if.dma rec_acq,

    // AXI4 write address
    output logic [  AxiIdW-1:0] awid,
    output logic [AxiAddrW-1:0] awaddr,
    output logic [ AxiLenW-1:0] awlen,
    output logic [         2:0] awsize,
    output logic [         1:0] awburst,
    output logic [         3:0] awcache,
    output logic [         2:0] awprot,
    output logic                awvalid,
    input  logic                awready,

    // AXI4 write data
    output logic [  AxiDataW-1:0] wdata,
    output logic [AxiDataW/8-1:0] wstrb,
    output logic                  wlast,
    output logic                  wvalid,
    input  logic                  wready,

    // AXI4 write response
    input  logic [AxiIdW-1:0] bid,
    input  logic [       1:0] bresp,
    input  logic              bvalid,
    output logic              bready,

    lfg_reg_if.unit reg_bus,

    output logic [NumRings-1:0] ring_published,
    output logic [NumRings-1:0] ring_threshold,
    output logic [NumRings-1:0] ring_dropped,
    output logic [NumRings-1:0] ring_axi_err
);

  typedef enum logic [1:0] {
    REG_IDLE,
    REG_EXEC,
    REG_DONE
  } reg_state_e;

  localparam logic [RegIndexW-1:0] RegIndexLast = DMA_FILL;

  // Register front end
  reg_state_e                                 reg_state;
  logic        [  RingSelW-1:0]               reg_ring;
  logic        [ RegIndexW-1:0]               reg_index;
  logic                                       reg_bad;
  logic                                       reg_write;
  logic        [      RegW-1:0]               reg_wdata;
  logic        [    RegW/8-1:0]               reg_wstrb;
  logic        [      RegW-1:0]               reg_rdata_q;
  logic                                       reg_err_q;
  logic                                       reg_ack_q;
  logic        [  NumRings-1:0]               cfg_valid;
  logic        [      RegW-1:0]               cfg_rdata     [      NumRings];
  logic        [  NumRings-1:0]               cfg_err;
  logic                                       cfg_err_sel;
  logic        [      RegW-1:0]               cfg_rdata_sel;

  // Ring side
  logic        [  NumRings-1:0]               cand_ready;
  dma_burst_t                                 cand          [      NumRings];
  logic        [  NumRings-1:0]               cand_grant;
  logic        [  NumRings-1:0]               ring_gen;
  logic        [  NumRings-1:0]               resp_valid;
  logic        [  NumRings-1:0]               stage_rd_en;
  logic        [  NumRings-1:0][AxiDataW-1:0] stage_rd_data;

  // Address arbitration
  logic        [  RingSelW-1:0]               rr_next;
  logic        [  NumRings-1:0]               aw_request;
  logic                                       aw_free;
  logic                                       grant_any;
  logic        [  RingSelW-1:0]               grant_ring;
  dma_burst_t                                 grant_burst;
  logic                                       grant_gen;

  // Flight queue
  dma_flight_t                                flight        [MaxOutstanding];
  logic        [FlightPtrW-1:0]               flight_wr;
  logic        [FlightPtrW-1:0]               flight_data;
  logic        [FlightPtrW-1:0]               flight_resp;
  logic        [FlightPtrW-1:0]               flight_head;
  logic        [FlightPtrW-1:0]               outstanding;
  logic        [  RingSelW-1:0]               data_ring;
  logic        [ BurstLenW-1:0]               data_len;
  logic        [  RingSelW-1:0]               resp_ring;
  logic                                       resp_last;
  logic        [  RingPtrW-1:0]               resp_end;
  logic                                       resp_gen;
  logic                                       burst_read;

  // Responses
  logic                                       resp_q;
  logic                                       resp_err_q;

  // Register access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_state   <= REG_IDLE;
      reg_ack_q   <= 1'b0;
      reg_err_q   <= 1'b0;
      reg_rdata_q <= '0;
    end else begin
      reg_ack_q <= 1'b0;
      case (reg_state)
        REG_IDLE: begin
          if (reg_bus.req) begin
            reg_state <= REG_EXEC;
          end
        end
        REG_EXEC: begin
          reg_ack_q   <= 1'b1;
          reg_err_q   <= reg_bad || cfg_err_sel;
          reg_rdata_q <= reg_bad ? '0 : cfg_rdata_sel;
          reg_state   <= REG_DONE;
        end
        default: reg_state <= REG_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (reg_state == REG_IDLE) begin
      reg_ring <= reg_bus.addr[RingWindowW+:RingSelW];
      reg_index <= reg_bus.addr[2+:RegIndexW];
      reg_bad   <= (reg_bus.addr[1:0] != 2'b00) ||
          (reg_bus.addr[RingWindowW+:RingSelW] >= RingSelW'(NumRings)) ||
          (reg_bus.addr[2+:RegIndexW] > RegIndexLast);
      reg_write <= reg_bus.write;
      reg_wdata <= reg_bus.wdata;
      reg_wstrb <= reg_bus.wstrb;
    end
  end

  always_comb begin
    cfg_err_sel   = 1'b0;
    cfg_rdata_sel = '0;
    for (int ring = 0; ring < NumRings; ring++) begin
      cfg_valid[ring] = (reg_state == REG_EXEC) && !reg_bad && (reg_ring == RingSelW'(ring));
      if (reg_ring == RingSelW'(ring)) begin
        cfg_err_sel   = cfg_err[ring];
        cfg_rdata_sel = cfg_rdata[ring];
      end
    end
  end

  assign reg_bus.ack   = reg_ack_q;
  assign reg_bus.rdata = reg_rdata_q;
  assign reg_bus.err   = reg_err_q;

  // Rings
  lfg_dma_ring #(
      .StageWhole(1'b0),
      .StageDepth(StageDepth)
  ) u_ring_obs (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec          (rec_obs),
      .cfg_valid    (cfg_valid[RING_OBS]),
      .cfg_write    (reg_write),
      .cfg_index    (reg_index),
      .cfg_wdata    (reg_wdata),
      .cfg_wstrb    (reg_wstrb),
      .cfg_rdata    (cfg_rdata[RING_OBS]),
      .cfg_err      (cfg_err[RING_OBS]),
      .cand_ready   (cand_ready[RING_OBS]),
      .cand         (cand[RING_OBS]),
      .cand_grant   (cand_grant[RING_OBS]),
      .gen          (ring_gen[RING_OBS]),
      .resp_valid   (resp_valid[RING_OBS]),
      .resp_err     (resp_err_q),
      .resp_last    (resp_last),
      .resp_end     (resp_end),
      .stage_rd_en  (stage_rd_en[RING_OBS]),
      .stage_rd_data(stage_rd_data[RING_OBS]),
      .published    (ring_published[RING_OBS]),
      .threshold_hit(ring_threshold[RING_OBS]),
      .dropped      (ring_dropped[RING_OBS]),
      .axi_err      (ring_axi_err[RING_OBS])
  );

  lfg_dma_ring #(
      .StageWhole(1'b1),
      .StageDepth(StageDepth)
  ) u_ring_snap (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec          (rec_snap),
      .cfg_valid    (cfg_valid[RING_SNAP]),
      .cfg_write    (reg_write),
      .cfg_index    (reg_index),
      .cfg_wdata    (reg_wdata),
      .cfg_wstrb    (reg_wstrb),
      .cfg_rdata    (cfg_rdata[RING_SNAP]),
      .cfg_err      (cfg_err[RING_SNAP]),
      .cand_ready   (cand_ready[RING_SNAP]),
      .cand         (cand[RING_SNAP]),
      .cand_grant   (cand_grant[RING_SNAP]),
      .gen          (ring_gen[RING_SNAP]),
      .resp_valid   (resp_valid[RING_SNAP]),
      .resp_err     (resp_err_q),
      .resp_last    (resp_last),
      .resp_end     (resp_end),
      .stage_rd_en  (stage_rd_en[RING_SNAP]),
      .stage_rd_data(stage_rd_data[RING_SNAP]),
      .published    (ring_published[RING_SNAP]),
      .threshold_hit(ring_threshold[RING_SNAP]),
      .dropped      (ring_dropped[RING_SNAP]),
      .axi_err      (ring_axi_err[RING_SNAP])
  );

  lfg_dma_ring #(
      .StageWhole(1'b1),
      .StageDepth(StageDepth)
  ) u_ring_acq (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec          (rec_acq),
      .cfg_valid    (cfg_valid[RING_ACQ]),
      .cfg_write    (reg_write),
      .cfg_index    (reg_index),
      .cfg_wdata    (reg_wdata),
      .cfg_wstrb    (reg_wstrb),
      .cfg_rdata    (cfg_rdata[RING_ACQ]),
      .cfg_err      (cfg_err[RING_ACQ]),
      .cand_ready   (cand_ready[RING_ACQ]),
      .cand         (cand[RING_ACQ]),
      .cand_grant   (cand_grant[RING_ACQ]),
      .gen          (ring_gen[RING_ACQ]),
      .resp_valid   (resp_valid[RING_ACQ]),
      .resp_err     (resp_err_q),
      .resp_last    (resp_last),
      .resp_end     (resp_end),
      .stage_rd_en  (stage_rd_en[RING_ACQ]),
      .stage_rd_data(stage_rd_data[RING_ACQ]),
      .published    (ring_published[RING_ACQ]),
      .threshold_hit(ring_threshold[RING_ACQ]),
      .dropped      (ring_dropped[RING_ACQ]),
      .axi_err      (ring_axi_err[RING_ACQ])
  );

  // Address arbitration, round robin from the ring after the last grant. A
  // ring that takes an error response in this cycle is not granted, because
  // its planner is being flushed.
  assign outstanding = flight_wr - flight_resp;
  assign aw_free = !awvalid && (outstanding < FlightPtrW'(MaxOutstanding));

  always_comb begin
    for (int ring = 0; ring < NumRings; ring++) begin
      aw_request[ring] = cand_ready[ring] && !(resp_valid[ring] && resp_err_q);
    end
  end

  always_comb begin
    grant_any  = 1'b0;
    grant_ring = '0;
    for (int step = NumRings - 1; step >= 0; step--) begin
      logic [RingSelW:0] pick;
      pick = {1'b0, rr_next} + (RingSelW + 1)'(step);
      if (pick >= (RingSelW + 1)'(NumRings)) begin
        pick = pick - (RingSelW + 1)'(NumRings);
      end
      for (int ring = 0; ring < NumRings; ring++) begin
        if (aw_request[ring] && (pick == (RingSelW + 1)'(ring))) begin
          grant_any  = 1'b1;
          grant_ring = RingSelW'(ring);
        end
      end
    end
  end

  always_comb begin
    grant_burst = '0;
    grant_gen   = 1'b0;
    for (int ring = 0; ring < NumRings; ring++) begin
      cand_grant[ring] = aw_free && grant_any && (grant_ring == RingSelW'(ring));
      if (grant_ring == RingSelW'(ring)) begin
        grant_burst = cand[ring];
        grant_gen   = ring_gen[ring];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      awaddr  <= '0;
      awlen   <= '0;
      awid    <= '0;
      awsize  <= '0;
      awburst <= '0;
      awcache <= '0;
      awprot  <= '0;
      rr_next <= '0;
    end else begin
      if (awvalid && awready) begin
        awvalid <= 1'b0;
      end
      if (aw_free && grant_any) begin
        awvalid <= 1'b1;
        awaddr  <= {grant_burst.addr, BeatBytesW'(0)};
        awlen   <= AxiLenW'(grant_burst.len - 1'b1);
        awsize  <= AxiSizeBeat;
        awburst <= AxiBurstIncr;
        awcache <= AxiCacheBufferable;
        rr_next <= (grant_ring == RingSelW'(NumRings - 1)) ? '0 : grant_ring + 1'b1;
      end
    end
  end

  // Flight queue, one entry per burst from its address grant to its response.
  // Responses come back in order, so the queue tells which ring and unit each
  // one closes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_wr   <= '0;
      flight_data <= '0;
      flight_resp <= '0;
    end else begin
      if (aw_free && grant_any) begin
        flight_wr <= flight_wr + 1'b1;
      end
      if (burst_read) begin
        flight_data <= flight_data + 1'b1;
      end
      if (resp_q) begin
        flight_resp <= flight_resp + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_free && grant_any) begin
      flight[flight_wr[FlightPtrW-2:0]] <= '{
          ring: grant_ring,
          len: grant_burst.len,
          last: grant_burst.last,
          end_ptr: grant_burst.end_ptr,
          gen: grant_gen
      };
    end
  end

  assign data_ring = flight[flight_data[FlightPtrW-2:0]].ring;
  assign data_len  = flight[flight_data[FlightPtrW-2:0]].len;
  // The entry that a response closes is read at the handshake, one cycle
  // ahead of its use, through a pointer that runs one response ahead of
  // flight_resp
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_head <= '0;
    end else if (bvalid && bready) begin
      flight_head <= flight_head + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bvalid && bready) begin
      resp_ring <= flight[flight_head[FlightPtrW-2:0]].ring;
      resp_last <= flight[flight_head[FlightPtrW-2:0]].last;
      resp_end  <= flight[flight_head[FlightPtrW-2:0]].end_ptr;
      resp_gen  <= flight[flight_head[FlightPtrW-2:0]].gen;
    end
  end


  // Write data, in address order
  lfg_dma_wdata u_wdata (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_valid  (flight_data != flight_wr),
      .burst_ring   (data_ring),
      .burst_len    (data_len),
      .burst_read   (burst_read),
      .stage_rd_en  (stage_rd_en),
      .stage_rd_data(stage_rd_data),
      .wdata        (wdata),
      .wstrb        (wstrb),
      .wlast        (wlast),
      .wvalid       (wvalid),
      .wready       (wready)
  );

  // Responses are registered before use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready     <= 1'b0;
      resp_q     <= 1'b0;
      resp_err_q <= 1'b0;
    end else begin
      bready     <= 1'b1;
      resp_q     <= bvalid && bready;
      resp_err_q <= bresp != AxiRespOkay;
    end
  end

  // A response of an older generation belongs to a unit already dropped
  always_comb begin
    for (int ring = 0; ring < NumRings; ring++) begin
      resp_valid[ring] = resp_q && (resp_ring == RingSelW'(ring)) && (resp_gen == ring_gen[ring]);
    end
  end

  // Every burst uses ID 0, the register block sends only the ring window here,
  // and unit ends are counted from unit_beats, so these inputs carry nothing new
  logic unused_inputs;
  assign unused_inputs = ^{
      bid,
      reg_bus.addr[ApbAddrW-1:RingWindowW+RingSelW],
      rec_obs.beat_last,
      rec_snap.beat_last,
      rec_acq.beat_last
  };

endmodule

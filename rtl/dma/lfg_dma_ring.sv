// One DMA ring: registers, unit admission, staging and publication
//
// A unit is admitted only with room for all of it in the ring, and where
// StageWhole is set in the staging RAM too. The published pointer moves when a
// unit's last burst is answered OKAY, and an error response drops every unit in
// flight, rewinds and stops the ring.
module lfg_dma_ring
  import lfg_pkg::*;
  import lfg_dma_pkg::*;
#(
    parameter bit StageWhole = 1'b1,
    parameter int unsigned StageDepth = StageDepthDefault
) (
    input logic clk,
    input logic rst_n,

    lfg_rec_if.dma rec,

    // Register access, answered in the same cycle and applied in the next
    input  logic                 cfg_valid,
    input  logic                 cfg_write,
    input  logic [RegIndexW-1:0] cfg_index,
    input  logic [     RegW-1:0] cfg_wdata,
    input  logic [   RegW/8-1:0] cfg_wstrb,
    output logic [     RegW-1:0] cfg_rdata,
    output logic                 cfg_err,

    // Burst candidate
    output logic       cand_ready,
    output dma_burst_t cand,
    input  logic       cand_grant,
    output logic       gen,

    // Response of a burst of the current generation
    input logic                resp_valid,
    input logic                resp_err,
    input logic                resp_last,
    input logic [RingPtrW-1:0] resp_end,

    // Staging read port
    input  logic                stage_rd_en,
    output logic [AxiDataW-1:0] stage_rd_data,

    // Interrupt set pulses
    output logic published,
    output logic threshold_hit,
    output logic dropped,
    output logic axi_err
);

  localparam int unsigned StageAddrW = $clog2(StageDepth);
  localparam int unsigned StagePtrW = StageAddrW + 1;

  typedef enum logic [2:0] {
    ADM_IDLE,
    ADM_USED,
    ADM_WRAP,
    ADM_TOTAL,
    ADM_FIT,
    ADM_ANSWER
  } adm_state_e;

  // Software registers
  logic [AxiAddrW-1:BeatBytesW] base;
  logic [RingSizeW-1:0] size;
  logic [RingPtrW-1:0] wr_ptr;
  logic [RingPtrW-1:0] rd_ptr;
  logic enable;
  logic stopped;
  logic [RingSizeW-1:0] threshold;
  logic [RegW-1:0] drops;
  logic [RingPtrW-1:0] fill;

  // Reservation and issue
  logic [RingPtrW-1:0] res_ptr;
  logic [RingPtrW-1:0] issue_ptr;
  logic [InflightW-1:0] inflight;

  // Admission pipeline
  adm_state_e adm_state;
  logic [UnitBeatsW-1:0] adm_beats;
  logic signed [RingCalcW-1:0] adm_used;
  logic signed [RingCalcW-1:0] adm_used_wrapped;
  logic signed [RingCalcW-1:0] adm_res_plus;
  logic signed [RingCalcW-1:0] adm_res_wrapped;
  logic signed [RingCalcW-1:0] adm_total;
  logic [RingPtrW-1:0] adm_new_res;
  logic adm_fits;
  logic [RingCalcW-1:0] adm_need;
  logic adm_restart;
  logic adm_answer;
  logic adm_accept;
  logic adm_hold;
  logic stage_room;

  // Inbound beats
  logic in_unit;
  logic [UnitBeatsW-1:0] in_left;
  logic discard;
  logic beat_take;
  logic beat_store;

  // Staging pointers
  logic [StagePtrW-1:0] stage_wr;
  logic [StagePtrW-1:0] stage_issue;
  logic [StagePtrW-1:0] stage_rd;
  logic [StagePtrW-1:0] stage_used;
  logic [StagePtrW-1:0] stage_avail;

  // Unit queue
  logic [UnitBeatsW-1:0] unit_queue[UnitQueueDepth];
  logic [UnitQueuePtrW-1:0] uq_wr;
  logic [UnitQueuePtrW-1:0] uq_rd;
  logic uq_full;
  logic uq_valid;
  logic uq_pop;

  // Planner
  logic plan_valid;
  dma_burst_t plan_burst;

  // Events
  logic err_event;
  logic pub_event;
  logic [RegW-1:0] drop_inc;
  logic drop_one;
  logic [RegW-1:0] drops_base;
  logic [RegW-1:0] drops_plus_one;
  logic [RegW-1:0] drops_plus_flight;

  // Fill and threshold
  logic signed [RingCalcW-1:0] fill_diff;
  logic [2:0] pub_pipe;

  // Register access
  logic [RegW-1:0] cfg_current;
  logic [RegW-1:0] cfg_merged;
  logic [RegW-1:0] drops_merged;
  logic cfg_wr_ok;
  logic cfg_idle;
  logic cfg_geometry;
  logic apply_base_lo_q;
  logic apply_base_hi_q;
  logic apply_size_q;
  logic apply_rd_ptr_q;
  logic apply_ctrl_q;
  logic apply_threshold_q;
  logic apply_drops_q;
  logic cfg_apply;
  logic apply_geometry_q;
  logic [RegW-1:0] apply_merged_q;
  logic [RegW-1:0] apply_wdata_q;
  logic [RegW/8-1:0] apply_wstrb_q;

  assign err_event = resp_valid && resp_err;
  assign pub_event = resp_valid && !resp_err && resp_last;

  // Register read and write checks
  assign cfg_idle  = !enable && (inflight == '0);

  always_comb begin
    cfg_current = '0;
    case (cfg_index)
      DMA_BASE_LO:   cfg_current = {base[RegW-1:BeatBytesW], BeatBytesW'(0)};
      DMA_BASE_HI:   cfg_current = RegW'(base[AxiAddrW-1:RegW]);
      DMA_SIZE:      cfg_current = RegW'(size);
      DMA_WR_PTR:    cfg_current = RegW'(wr_ptr);
      DMA_RD_PTR:    cfg_current = RegW'(rd_ptr);
      DMA_CTRL:      cfg_current = RegW'(enable);
      DMA_STATUS:    cfg_current = {inflight, 14'b0, stopped, enable};
      DMA_THRESHOLD: cfg_current = RegW'(threshold);
      DMA_DROPS:     cfg_current = drops;
      DMA_FILL:      cfg_current = RegW'(fill);
      default:       cfg_current = '0;
    endcase
  end

  always_comb begin
    for (int byte_index = 0; byte_index < RegW / 8; byte_index++) begin
      cfg_merged[byte_index*8+:8] = cfg_wstrb[byte_index] ? cfg_wdata[byte_index*8+:8]
                                                          : cfg_current[byte_index*8+:8];
    end
  end

  // The counter merges with its own value, to keep the register mux off its add
  always_comb begin
    for (int byte_index = 0; byte_index < RegW / 8; byte_index++) begin
      drops_merged[byte_index*8+:8] = apply_wstrb_q[byte_index] ? apply_wdata_q[byte_index*8+:8]
                                                                : drops[byte_index*8+:8];
    end
  end

  always_comb begin
    cfg_wr_ok = 1'b0;
    case (cfg_index)
      DMA_BASE_LO, DMA_BASE_HI: cfg_wr_ok = cfg_idle;
      DMA_SIZE: begin
        cfg_wr_ok = cfg_idle && (cfg_merged[BeatBytesW-1:0] == '0) &&
            (cfg_merged >= RegW'(RingSizeMin)) && (cfg_merged <= RegW'(RingSizeMax));
      end
      DMA_RD_PTR: begin
        cfg_wr_ok = (cfg_merged[BeatBytesW-1:0] == '0) && (cfg_merged < RegW'(size));
      end
      DMA_CTRL:                 cfg_wr_ok = !cfg_merged[0] || (size != '0);
      DMA_THRESHOLD:            cfg_wr_ok = 1'b1;
      DMA_DROPS:                cfg_wr_ok = 1'b1;
      default:                  cfg_wr_ok = 1'b0;
    endcase
  end

  assign cfg_rdata = cfg_write ? '0 : cfg_current;
  assign cfg_err   = cfg_write && !cfg_wr_ok;

  // A checked write lands one cycle later, from registers, to keep the read
  // mux and the checks off the pointers and the drop counter. The checks still
  // hold then, because only software writes the registers they read and an
  // idle ring stays idle until software enables it. CTRL acts only on a
  // written strobe, since an error response in between may clear the enable.
  assign cfg_apply = cfg_valid && cfg_write && cfg_wr_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_base_lo_q   <= 1'b0;
      apply_base_hi_q   <= 1'b0;
      apply_size_q      <= 1'b0;
      apply_rd_ptr_q    <= 1'b0;
      apply_ctrl_q      <= 1'b0;
      apply_threshold_q <= 1'b0;
      apply_drops_q     <= 1'b0;
      apply_geometry_q  <= 1'b0;
    end else begin
      apply_base_lo_q <= cfg_apply && (cfg_index == DMA_BASE_LO);
      apply_base_hi_q <= cfg_apply && (cfg_index == DMA_BASE_HI);
      apply_size_q <= cfg_apply && (cfg_index == DMA_SIZE);
      apply_rd_ptr_q <= cfg_apply && (cfg_index == DMA_RD_PTR);
      apply_ctrl_q <= cfg_apply && (cfg_index == DMA_CTRL);
      apply_threshold_q <= cfg_apply && (cfg_index == DMA_THRESHOLD);
      apply_drops_q <= cfg_apply && (cfg_index == DMA_DROPS);
      apply_geometry_q  <= cfg_valid && cfg_write &&
          (cfg_index inside {DMA_BASE_LO, DMA_BASE_HI, DMA_SIZE, DMA_CTRL});
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_valid) begin
      apply_merged_q <= cfg_merged;
      apply_wdata_q  <= cfg_wdata;
      apply_wstrb_q  <= cfg_wstrb;
    end
  end

  // Any write that could change the admission inputs restarts a pending answer,
  // refused or not
  assign cfg_geometry = apply_geometry_q;

  // Admission, a five-cycle decision that holds one add per stage
  assign adm_restart = err_event || cfg_geometry;
  assign stage_room = (RegW'(stage_used) + RegW'(adm_beats)) <= RegW'(StageDepth);
  assign adm_hold = (adm_state == ADM_ANSWER) && !StageWhole && uq_full;
  assign adm_answer = (adm_state == ADM_ANSWER) && !adm_restart && !adm_hold;
  assign adm_accept = adm_fits && enable && (adm_beats != '0) && !uq_full &&
      (!StageWhole || stage_room);
  assign adm_need = RingCalcW'(adm_beats) << BeatBytesW;

  always_ff @(posedge clk) begin
    if (!rst_n || adm_restart) begin
      adm_state <= ADM_IDLE;
    end else begin
      case (adm_state)
        ADM_IDLE: begin
          if (rec.unit_valid && !in_unit) begin
            adm_state <= ADM_USED;
          end
        end
        ADM_USED:   adm_state <= ADM_WRAP;
        ADM_WRAP:   adm_state <= ADM_TOTAL;
        ADM_TOTAL:  adm_state <= ADM_FIT;
        ADM_FIT:    adm_state <= ADM_ANSWER;
        ADM_ANSWER: if (!adm_hold) adm_state <= ADM_IDLE;
        default:    adm_state <= ADM_IDLE;
      endcase
    end
  end

  // Admission datapath. Only the offer's size and the used bytes load in their
  // own state, and every later stage runs every cycle from held inputs. A stage
  // that loaded only in its state let synthesis share one subtractor between
  // the wrap and fit stages, with the state decode in front of the carry chain.
  always_ff @(posedge clk) begin
    if (adm_state == ADM_IDLE) begin
      adm_beats <= rec.unit_beats;
    end
  end

  always_ff @(posedge clk) begin
    if (adm_state == ADM_USED) begin
      adm_used <= RingCalcW'(res_ptr) - RingCalcW'(rd_ptr);
    end
  end

  always_ff @(posedge clk) begin
    adm_res_plus <= RingCalcW'(res_ptr) + adm_need;
    adm_used_wrapped <= adm_used[RingCalcW-1] ? adm_used + RingCalcW'(size) : adm_used;
    adm_res_wrapped <= adm_res_plus - RingCalcW'(size);
    adm_total <= adm_used_wrapped + adm_need;
    adm_new_res      <= adm_res_wrapped[RingCalcW-1] ? adm_res_plus[RingPtrW-1:0]
                                                     : adm_res_wrapped[RingPtrW-1:0];
    adm_fits <= adm_total < RingCalcW'(size);
  end

  assign rec.unit_ready = adm_answer;
  assign rec.unit_accept = adm_answer && adm_accept;

  // Inbound beats
  assign rec.beat_ready = in_unit && (discard || (stage_used < StagePtrW'(StageDepth)));
  assign beat_take = rec.beat_valid && rec.beat_ready;
  assign beat_store = beat_take && !discard && !err_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_unit <= 1'b0;
      in_left <= '0;
      discard <= 1'b0;
    end else begin
      if (adm_answer && adm_accept) begin
        in_unit <= 1'b1;
        in_left <= adm_beats;
      end else if (beat_take) begin
        in_left <= in_left - 1'b1;
        if (in_left == UnitBeatsW'(1)) begin
          in_unit <= 1'b0;
          discard <= 1'b0;
        end else if (err_event) begin
          discard <= 1'b1;
        end
      end else if (err_event && in_unit) begin
        discard <= 1'b1;
      end
    end
  end

  // Staging RAM
  assign stage_used  = stage_wr - stage_rd;
  assign stage_avail = stage_wr - stage_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_wr    <= '0;
      stage_issue <= '0;
      stage_rd    <= '0;
    end else begin
      // An error drops the staged beats that no burst has claimed yet
      if (err_event) begin
        stage_wr <= stage_issue;
      end else if (beat_store) begin
        stage_wr <= stage_wr + 1'b1;
      end
      if (cand_grant) begin
        stage_issue <= stage_issue + StagePtrW'(plan_burst.len);
      end
      if (stage_rd_en) begin
        stage_rd <= stage_rd + 1'b1;
      end
    end
  end

  lfg_ram_2p #(
      .DEPTH(StageDepth),
      .WIDTH(AxiDataW)
  ) u_stage (
      .clk    (clk),
      .rd_en  (stage_rd_en),
      .rd_addr(stage_rd[StageAddrW-1:0]),
      .rd_data(stage_rd_data),
      .wr_en  (beat_store),
      .wr_addr(stage_wr[StageAddrW-1:0]),
      .wr_data(rec.beat_data)
  );

  // Unit queue
  assign uq_full  = (uq_wr - uq_rd) == UnitQueuePtrW'(UnitQueueDepth);
  assign uq_valid = uq_wr != uq_rd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uq_wr <= '0;
      uq_rd <= '0;
    end else if (err_event) begin
      uq_rd <= uq_wr;
    end else begin
      if (adm_answer && adm_accept) begin
        uq_wr <= uq_wr + 1'b1;
      end
      if (uq_pop) begin
        uq_rd <= uq_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adm_answer && adm_accept) begin
      unit_queue[uq_wr[UnitQueuePtrW-2:0]] <= adm_beats;
    end
  end

  // Burst planning
  lfg_dma_plan u_plan (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (err_event),
      .base      (base),
      .size_beats(size[RingSizeW-1:BeatBytesW]),
      .issue_ptr (issue_ptr),
      .unit_valid(uq_valid),
      .unit_beats(unit_queue[uq_rd[UnitQueuePtrW-2:0]]),
      .unit_pop  (uq_pop),
      .cand_valid(plan_valid),
      .cand      (plan_burst),
      .cand_grant(cand_grant)
  );

  assign cand_ready = plan_valid && (stage_avail >= StagePtrW'(plan_burst.len));
  assign cand = plan_burst;

  // Pointers, counters and control
  assign drop_one = adm_answer && !adm_accept;

  always_comb begin
    drop_inc = '0;
    if (err_event) begin
      drop_inc = RegW'(inflight);
    end else if (drop_one) begin
      drop_inc = RegW'(1);
    end
  end

  // Both sums of the drop counter are formed from registers, and the late
  // admission answer only picks one. This keeps it off the 32-bit carry.
  assign drops_base = apply_drops_q ? drops_merged : drops;
  assign drops_plus_one = drops_base + RegW'(1);
  assign drops_plus_flight = drops_base + RegW'(inflight);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base      <= '0;
      size      <= '0;
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      res_ptr   <= '0;
      issue_ptr <= '0;
      enable    <= 1'b0;
      stopped   <= 1'b0;
      threshold <= '0;
      drops     <= '0;
      inflight  <= '0;
      gen       <= 1'b0;
    end else begin
      // Software writes
      if (apply_base_lo_q) begin
        base[RegW-1:BeatBytesW] <= apply_merged_q[RegW-1:BeatBytesW];
      end
      if (apply_base_hi_q) begin
        base[AxiAddrW-1:RegW] <= apply_merged_q[AxiAddrW-RegW-1:0];
      end
      if (apply_size_q) begin
        size      <= apply_merged_q[RingSizeW-1:0];
        wr_ptr    <= '0;
        rd_ptr    <= '0;
        res_ptr   <= '0;
        issue_ptr <= '0;
      end
      if (apply_rd_ptr_q) begin
        rd_ptr <= apply_merged_q[RingPtrW-1:0];
      end
      if (apply_ctrl_q && apply_wstrb_q[0]) begin
        enable <= apply_wdata_q[0];
        if (apply_wdata_q[0]) begin
          stopped <= 1'b0;
        end
      end
      if (apply_threshold_q) begin
        threshold <= apply_merged_q[RingSizeW-1:0];
      end

      if (err_event) begin
        drops <= drops_plus_flight;
      end else if (drop_one) begin
        drops <= drops_plus_one;
      end else begin
        drops <= drops_base;
      end

      // Admission and issue
      if (adm_answer && adm_accept) begin
        res_ptr <= adm_new_res;
      end
      if (cand_grant) begin
        issue_ptr <= plan_burst.end_ptr;
      end

      // Responses. An error wins over a CTRL write in the same cycle.
      if (err_event) begin
        enable    <= 1'b0;
        stopped   <= 1'b1;
        gen       <= !gen;
        res_ptr   <= wr_ptr;
        issue_ptr <= wr_ptr;
        inflight  <= '0;
      end else begin
        inflight <= inflight + InflightW'(adm_answer && adm_accept) - InflightW'(pub_event);
      end
      if (pub_event) begin
        wr_ptr <= resp_end;
      end
    end
  end

  // Fill level, two cycles behind the pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_diff <= '0;
      fill      <= '0;
    end else begin
      fill_diff <= RingCalcW'(wr_ptr) - RingCalcW'(rd_ptr);
      fill      <= fill_diff[RingCalcW-1] ? RingPtrW'(fill_diff + RingCalcW'(size))
                                          : RingPtrW'(fill_diff);
    end
  end

  // Interrupt set pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pub_pipe      <= '0;
      published     <= 1'b0;
      threshold_hit <= 1'b0;
      dropped       <= 1'b0;
      axi_err       <= 1'b0;
    end else begin
      pub_pipe      <= {pub_pipe[1:0], pub_event};
      published     <= pub_event;
      threshold_hit <= pub_pipe[2] && (threshold != '0) && (RingSizeW'(fill) >= threshold);
      dropped       <= drop_inc != '0;
      axi_err       <= err_event;
    end
  end

endmodule

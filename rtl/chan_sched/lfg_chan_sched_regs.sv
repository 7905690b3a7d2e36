// Scheduler registers, configuration banks and statistics
//
// We answer the scheduler part of every channel window and the scheduler's
// global page, and keep both configuration banks of every channel. An access
// selects its channel's state in one cycle, is decided in the next and is
// answered in the one after.
module lfg_chan_sched_regs
  import lfg_pkg::*;
  import lfg_chan_sched_pkg::*;
#(
    parameter int unsigned Channels = NumChannels
) (
    input logic clk,
    input logic rst_n,

    // Register bus
    input  logic                req,
    input  logic                write,
    input  logic [ApbAddrW-1:0] addr,
    input  logic [    RegW-1:0] wdata,
    input  logic [  RegW/8-1:0] wstrb,
    output logic                ack,
    output logic [    RegW-1:0] rdata,
    output logic                err,

    // Channel views
    input logic [Channels-1:0][       2:0] state,
    input logic [Channels-1:0][ LagSW-1:0] lag,
    input logic [Channels-1:0][CauseW-1:0] causes,
    input logic [Channels-1:0]             active,
    input logic                            copy_valid,
    input logic [   ChanW-1:0]             copy_chan,
    input logic [Channels-1:0]             lock,
    input logic [Channels-1:0]             pending,
    input logic [Channels-1:0]             guard_open,
    input logic [Channels-1:0]             switched,

    // Stamps
    input logic              stamp_write,
    input logic [ ChanW-1:0] stamp_write_chan,
    input logic [BlockW-1:0] stamp_write_block,

    // Next epoch through the context read port
    output logic              ctx_req,
    output logic [ ChanW-1:0] ctx_chan,
    input  logic              ctx_gnt,
    input  logic              ctx_valid,
    input  logic [EpochW-1:0] ctx_next_epoch,

    // Commands to the control logic
    output logic              stop_valid,
    output logic [ ChanW-1:0] stop_chan,
    output logic              cause_clear_valid,
    output logic [ ChanW-1:0] cause_clear_chan,
    output logic [CauseW-1:0] cause_clear_bits,

    // Commits
    output logic             commit_req,
    output logic [ChanW-1:0] commit_chan,
    output logic             commit_guarded,
    output logic             commit_band_ok,
    input  logic             commit_ack,
    input  logic             commit_err,

    // Active configuration
    output logic      [  Channels-1:0]            engine_sel,
    output logic      [  Channels-1:0]            band_sel,
    input  logic      [NumEngines-1:0][ChanW-1:0] pick_chan,
    output chan_cfg_t [NumEngines-1:0]            pick_cfg,
    output chan_cfg_t [NumEngines-1:0]            pick_new_cfg,
    output logic      [  Channels-1:0]            rate_change,

    // Statistics
    input logic [NumEngines-1:0]            issue,
    input logic [NumEngines-1:0][LagSW-1:0] issue_lag,
    input logic [NumEngines-1:0]            engine_busy,
    input logic                             overrun_any
);

  localparam int unsigned AddrW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned ChanFieldW = 8;
  localparam int unsigned CfgFieldW = 4;
  localparam logic [RegW-1:0] SpacingLow = RegW'(SpacingMin);
  localparam logic [RegW-1:0] SpacingHigh = RegW'(SpacingMax);
  localparam logic [LagW-1:0] LagOverrunW = LagW'(LagOverrun);
  localparam int unsigned PadChannels = 1 << AddrW;

  // One channel's state as the access sees it
  typedef struct packed {
    logic              active;
    chan_cfg_t         bank0;
    chan_cfg_t         bank1;
    logic [2:0]        state;
    logic [CauseW-1:0] causes;
    logic [LagSW-1:0]  lag;
    logic              pending;
    logic              guard;
    logic              lock;
  } chan_view_t;

  // Configuration banks
  chan_cfg_t  [   Channels-1:0]               bank0_q;
  chan_cfg_t  [   Channels-1:0]               bank1_q;

  // Access, select stage then decide stage
  logic                                       take;
  logic                                       decide;
  logic                                       decide_q;
  logic                                       stale;
  logic                                       copy_hit_q;
  logic                                       ctrl_hit_q;
  logic                                       write_q;
  logic       [       RegW-1:0]               wdata_q;
  logic       [     RegW/8-1:0]               wstrb_q;
  logic       [   ApbAddrW-1:0]               addr_q;
  chan_view_t [PadChannels-1:0]               views;
  chan_view_t                                 view_q;
  logic       [PadChannels-1:0]               active_pad;
  logic       [PadChannels-1:0]               stamped_pad;
  chan_cfg_t  [PadChannels-1:0]               active_cfg_pad;
  chan_cfg_t  [PadChannels-1:0]               shadow_cfg_pad;
  logic                                       ack_q;
  logic                                       err_q;
  logic       [       RegW-1:0]               rdata_q;
  logic                                       stamp_lo_q;
  logic                                       stamp_hi_q;
  logic                                       epoch_wait_q;
  logic                                       epoch_asked_q;
  logic                                       commit_wait_q;
  logic                                       commit_band_ok_q;
  logic                                       stamp_rd_valid;
  logic       [     BlockW-1:0]               stamp_rd_data;
  logic       [   Channels-1:0]               stamped_q;
  logic                                       stamp_valid_q;

  // Decode
  logic                                       in_window;
  logic                                       in_global;
  logic       [ ChanFieldW-1:0]               chan_field;
  logic       [      ChanW-1:0]               chan;
  logic       [      AddrW-1:0]               chan_index;
  logic       [            7:0]               offset;
  logic       [       RegW-1:0]               strobe_bits;
  logic                                       shadow_bank;
  chan_cfg_t                                  shadow_cfg;
  logic                                       active_band;
  logic                                       active_engine;
  logic                                       copy_busy;

  // Addressed channel
  logic                                       sel_active;
  chan_cfg_t                                  sel_bank0;
  chan_cfg_t                                  sel_bank1;
  logic       [            2:0]               sel_state;
  logic       [     CauseW-1:0]               sel_causes;
  logic       [      LagSW-1:0]               sel_lag;
  logic                                       sel_stamped;
  logic                                       sel_lock;
  logic                                       sel_pending;
  logic                                       sel_guard;

  // Statistics
  logic       [   CounterW-1:0]               cycles_q;
  logic       [ NumEngines-1:0][CounterW-1:0] busy_q;
  logic       [ NumEngines-1:0][CounterW-1:0] bursts_q;
  logic       [ NumEngines-1:0][CounterW-1:0] bursts_plus_one;
  logic       [ NumEngines-1:0][CounterW-1:0] busy_plus_one;
  logic       [ NumEngines-1:0][CounterW-1:0] busy_cap_q;
  logic       [ NumEngines-1:0][CounterW-1:0] bursts_cap_q;
  logic       [       LagW-1:0]               max_lag_q;
  logic       [       LagW-1:0]               max_lag_next;

  // Access outcome
  logic                                       acc_err;
  logic       [       RegW-1:0]               acc_rdata;
  logic                                       acc_stamp_lo;
  logic                                       acc_stamp_hi;
  logic                                       acc_epoch;
  logic                                       acc_capture;
  logic                                       acc_cfg_write;
  logic                                       acc_spacing_write;
  logic       [       RegW-1:0]               merged;
  logic                                       acc_stop;
  logic                                       acc_clear;
  logic                                       acc_commit;
  logic       [            2:0]               cmd_bits;

  function automatic logic [RegW-1:0] merge_bytes(input logic [RegW-1:0] old_value,
                                                  input logic [RegW-1:0] new_value,
                                                  input logic [RegW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // The wide per-channel select takes a cycle of its own. The decide stage
  // redoes it when a copy-forward or a bank flip touched the channel in
  // between, because a write must merge into and land in the current shadow.
  assign take   = req && !ack_q && !epoch_wait_q && !commit_wait_q && !decide_q;
  assign stale  = in_window && (copy_hit_q || (active_pad[chan_index] != view_q.active));
  assign decide = decide_q && !stale;

  // Padded views, indexed as a balanced mux
  always_comb begin
    views          = '0;
    active_pad     = '0;
    stamped_pad    = '0;
    active_cfg_pad = '0;
    shadow_cfg_pad = '0;
    for (int index = 0; index < Channels; index++) begin
      views[index] = '{
          active: active[index],
          bank0: bank0_q[index],
          bank1: bank1_q[index],
          state: state[index],
          causes: causes[index],
          lag: lag[index],
          pending: pending[index],
          guard: guard_open[index],
          lock: lock[index]
      };
      active_pad[index] = active[index];
      stamped_pad[index] = stamped_q[index];
      active_cfg_pad[index] = active[index] ? bank1_q[index] : bank0_q[index];
      shadow_cfg_pad[index] = active[index] ? bank0_q[index] : bank1_q[index];
    end
  end

  // Select stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_q <= 1'b0;
    end else begin
      decide_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      addr_q <= addr;
      write_q <= write;
      wdata_q <= wdata;
      wstrb_q <= wstrb;
      view_q <= views[AddrW'(addr[8+:ChanW])];
      copy_hit_q <= copy_valid && (copy_chan == addr[8+:ChanW]);
      ctrl_hit_q <= (addr[ApbAddrW-1:8] == GlobalPage) && (addr[7:0] == OffCtrl) && write && wstrb[0];
    end
  end

  // Address decode
  always_comb begin
    in_window  = (addr_q[ApbAddrW-1:ApbAddrW-4] == ChanWindowPage);
    in_global  = (addr_q[ApbAddrW-1:8] == GlobalPage);
    chan_field = addr_q[15:8];
    chan       = chan_field[ChanW-1:0];
    chan_index = AddrW'(chan);
    offset     = addr_q[7:0];
    if (chan_field >= ChanFieldW'(Channels)) begin
      in_window = 1'b0;
    end
    for (int byte_index = 0; byte_index < RegW / 8; byte_index++) begin
      strobe_bits[byte_index*8+:8] = {8{wstrb_q[byte_index]}};
    end
  end

  // The lock is sampled with the view. It rises only when a commit written
  // through this block is accepted, which is over before the next access.
  assign sel_active    = view_q.active;
  assign sel_bank0     = view_q.bank0;
  assign sel_bank1     = view_q.bank1;
  assign sel_state     = view_q.state;
  assign sel_causes    = view_q.causes;
  assign sel_lag       = view_q.lag;
  assign sel_pending   = view_q.pending;
  assign sel_guard     = view_q.guard;
  assign sel_lock      = view_q.lock;
  assign sel_stamped   = stamped_pad[chan_index];

  assign shadow_bank   = !sel_active;
  assign shadow_cfg    = shadow_bank ? sel_bank1 : sel_bank0;
  assign active_band   = shadow_bank ? sel_bank0.band : sel_bank1.band;
  assign active_engine = shadow_bank ? sel_bank0.engine : sel_bank1.engine;
  assign copy_busy     = (copy_valid && (copy_chan == chan)) || sel_lock;
  assign cmd_bits      = wdata_q[CmdGuarded:CmdStop];

  // Access decision
  always_comb begin
    acc_err           = 1'b0;
    acc_rdata         = '0;
    acc_stamp_lo      = 1'b0;
    acc_stamp_hi      = 1'b0;
    acc_epoch         = 1'b0;
    acc_capture       = 1'b0;
    acc_cfg_write     = 1'b0;
    acc_spacing_write = 1'b0;
    acc_stop          = 1'b0;
    acc_clear         = 1'b0;
    acc_commit        = 1'b0;
    merged            = '0;

    if (addr_q[1:0] != 2'b00) begin
      acc_err = 1'b1;
    end else if (in_window) begin
      case (offset)
        OffCmd: begin
          if (!write_q) begin
            acc_err = 1'b1;
          end else if (wstrb_q[0] && (wdata_q[CmdCommit] || wdata_q[CmdGuarded])) begin
            // A commit needs exactly one command bit, and the control logic
            // decides the rest
            acc_err    = !$onehot(cmd_bits);
            acc_commit = !acc_err;
          end else begin
            acc_stop = wstrb_q[0] && wdata_q[CmdStop];
          end
        end
        OffStatus: begin
          if (write_q) begin
            acc_clear = wstrb_q[1];
          end else begin
            acc_rdata[2:0] = sel_state;
            acc_rdata[StatusBankBit] = sel_active;
            acc_rdata[StatusEngineBit] = active_engine;
            acc_rdata[StatusPendingBit] = sel_pending;
            acc_rdata[StatusGuardBit] = sel_guard;
            acc_rdata[StatusCauseLsb+:CauseW] = sel_causes;
          end
        end
        OffStampLo: begin
          acc_err      = write_q;
          acc_stamp_lo = !write_q;
        end
        OffStampHi: begin
          acc_err      = write_q;
          acc_stamp_hi = !write_q;
        end
        OffCfg: begin
          merged = merge_bytes(RegW'({shadow_cfg.mode, shadow_cfg.engine, shadow_cfg.band}),
                               wdata_q, strobe_bits);
          if (write_q) begin
            acc_err = copy_busy || (merged[3:2] == SigModeIllegal);
            acc_cfg_write = !acc_err;
          end else begin
            acc_rdata[CfgFieldW-1:0] = {shadow_cfg.mode, shadow_cfg.engine, shadow_cfg.band};
          end
        end
        OffSpacing: begin
          merged = merge_bytes(RegW'(shadow_cfg.spacing), wdata_q, strobe_bits);
          if (write_q) begin
            acc_err = copy_busy || (merged < SpacingLow) || (merged > SpacingHigh);
            acc_spacing_write = !acc_err;
          end else begin
            acc_rdata[SpacingW-1:0] = shadow_cfg.spacing;
          end
        end
        OffLag: begin
          acc_err = write_q;
          acc_rdata[LagW-1:0] = sel_lag[LagSW-1] ? '0 : sel_lag[LagW-1:0];
        end
        OffNextEpoch: begin
          acc_err   = write_q;
          acc_epoch = !write_q;
        end
        default: acc_err = 1'b1;
      endcase
    end else if (in_global) begin
      case (offset)
        OffCycles: begin
          acc_err     = write_q;
          acc_capture = !write_q;
          acc_rdata   = cycles_q;
        end
        OffBusy0: begin
          acc_err   = write_q;
          acc_rdata = busy_cap_q[0];
        end
        OffBusy1: begin
          acc_err   = write_q;
          acc_rdata = busy_cap_q[1];
        end
        OffBursts0: begin
          acc_err   = write_q;
          acc_rdata = bursts_cap_q[0];
        end
        OffBursts1: begin
          acc_err   = write_q;
          acc_rdata = bursts_cap_q[1];
        end
        OffMaxLag: begin
          acc_err   = write_q;
          acc_rdata = RegW'(max_lag_q);
        end
        OffCtrl: acc_err = !write_q;
        default: acc_err = 1'b1;
      endcase
    end else begin
      acc_err = 1'b1;
    end
  end

  // Response. Stamp reads wait one cycle for their RAM, next-epoch reads for
  // the context read port and commits for the control logic's decision.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q            <= 1'b0;
      err_q            <= 1'b0;
      rdata_q          <= '0;
      stamp_lo_q       <= 1'b0;
      stamp_hi_q       <= 1'b0;
      epoch_wait_q     <= 1'b0;
      epoch_asked_q    <= 1'b0;
      ctx_chan         <= '0;
      commit_wait_q    <= 1'b0;
      commit_chan      <= '0;
      commit_guarded   <= 1'b0;
      commit_band_ok_q <= 1'b0;
    end else begin
      ack_q      <= 1'b0;
      stamp_lo_q <= 1'b0;
      stamp_hi_q <= 1'b0;
      if (decide) begin
        err_q   <= acc_err;
        rdata_q <= acc_err ? '0 : acc_rdata;
        if (!acc_err && acc_epoch) begin
          epoch_wait_q  <= 1'b1;
          epoch_asked_q <= 1'b0;
          ctx_chan      <= chan;
        end else if (!acc_err && acc_commit) begin
          commit_wait_q    <= 1'b1;
          commit_chan      <= chan;
          commit_guarded   <= wdata_q[CmdGuarded];
          commit_band_ok_q <= (shadow_cfg.band == active_band);
        end else begin
          ack_q      <= 1'b1;
          stamp_lo_q <= !acc_err && acc_stamp_lo;
          stamp_hi_q <= !acc_err && acc_stamp_hi;
        end
      end else if (commit_wait_q) begin
        if (commit_ack) begin
          commit_wait_q <= 1'b0;
          err_q         <= commit_err;
          ack_q         <= 1'b1;
        end
      end else if (epoch_wait_q) begin
        if (ctx_gnt) begin
          epoch_asked_q <= 1'b1;
        end
        if (ctx_valid) begin
          epoch_wait_q <= 1'b0;
          rdata_q      <= RegW'(ctx_next_epoch);
          ack_q        <= 1'b1;
        end
      end
    end
  end

  assign ctx_req = epoch_wait_q && !epoch_asked_q;
  assign commit_req = commit_wait_q;
  assign commit_band_ok = commit_band_ok_q;

  always_comb begin
    rdata = rdata_q;
    if (stamp_lo_q) begin
      rdata = stamp_rd_valid ? stamp_rd_data[RegW-1:0] : '0;
    end else if (stamp_hi_q) begin
      rdata = stamp_rd_valid ? RegW'(stamp_rd_data[BlockW-1:RegW]) : '0;
    end
  end

  assign ack = ack_q;
  assign err = err_q;

  // Stamps, the RAM has no reset, so a flag per channel says a stamp exists
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamped_q <= '0;
    end else if (stamp_write && (stamp_write_chan < ChanW'(Channels))) begin
      stamped_q[stamp_write_chan[AddrW-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_valid_q <= 1'b0;
    end else if (decide) begin
      stamp_valid_q <= in_window && sel_stamped;
    end
  end

  assign stamp_rd_valid = stamp_valid_q;

  lfg_ram_2p #(
      .DEPTH(Channels),
      .WIDTH(BlockW)
  ) u_stamp_ram (
      .clk    (clk),
      .rd_en  (decide && (acc_stamp_lo || acc_stamp_hi)),
      .rd_addr(chan_index),
      .rd_data(stamp_rd_data),
      .wr_en  (stamp_write && (stamp_write_chan < ChanW'(Channels))),
      .wr_addr(stamp_write_chan[AddrW-1:0]),
      .wr_data(stamp_write_block)
  );

  // Commands, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_valid        <= 1'b0;
      stop_chan         <= '0;
      cause_clear_valid <= 1'b0;
      cause_clear_chan  <= '0;
      cause_clear_bits  <= '0;
    end else begin
      stop_valid        <= decide && !acc_err && acc_stop;
      cause_clear_valid <= decide && !acc_err && acc_clear;
      if (decide) begin
        stop_chan        <= chan;
        cause_clear_chan <= chan;
        cause_clear_bits <= wdata_q[StatusCauseLsb+:CauseW];
      end
    end
  end

  // Configuration banks: software writes the shadow, a copy-forward copies the
  // active bank into the shadow, and the active bank feeds the control logic
  // and the prefetches
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < Channels; index++) begin
        bank0_q[index] <= CfgReset;
        bank1_q[index] <= CfgReset;
      end
    end else begin
      if (decide && acc_cfg_write) begin
        if (shadow_bank) begin
          bank1_q[chan_index].band   <= merged[0];
          bank1_q[chan_index].engine <= merged[1];
          bank1_q[chan_index].mode   <= sig_mode_e'(merged[3:2]);
        end else begin
          bank0_q[chan_index].band   <= merged[0];
          bank0_q[chan_index].engine <= merged[1];
          bank0_q[chan_index].mode   <= sig_mode_e'(merged[3:2]);
        end
      end
      if (decide && acc_spacing_write) begin
        if (shadow_bank) begin
          bank1_q[chan_index].spacing <= merged[SpacingW-1:0];
        end else begin
          bank0_q[chan_index].spacing <= merged[SpacingW-1:0];
        end
      end
      for (int index = 0; index < Channels; index++) begin
        if (copy_valid && (copy_chan == ChanW'(index))) begin
          if (active[index]) begin
            bank0_q[index] <= bank1_q[index];
          end else begin
            bank1_q[index] <= bank0_q[index];
          end
        end
      end
    end
  end

  // After its switch dump a channel runs on the new bank's engine
  always_comb begin
    for (int index = 0; index < Channels; index++) begin
      engine_sel[index] = (active[index] != switched[index]) ? bank1_q[index].engine :
          bank0_q[index].engine;
      band_sel[index] = active[index] ? bank1_q[index].band : bank0_q[index].band;
      rate_change[index] = (bank0_q[index].mode == SIG_BPSK10) !=
          (bank1_q[index].mode == SIG_BPSK10);
    end
    for (int engine = 0; engine < NumEngines; engine++) begin
      pick_cfg[engine]     = active_cfg_pad[AddrW'(pick_chan[engine])];
      pick_new_cfg[engine] = shadow_cfg_pad[AddrW'(pick_chan[engine])];
    end
  end

  // Statistics, a clear stores the increment of the same cycle
  always_comb begin
    max_lag_next = max_lag_q;
    if (decide_q && ctrl_hit_q && wdata_q[CtrlClearMaxLag]) begin
      max_lag_next = '0;
    end
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (issue[engine] && !issue_lag[engine][LagSW-1] &&
          (issue_lag[engine][LagW-1:0] > max_lag_next)) begin
        max_lag_next = issue_lag[engine][LagW-1:0];
      end
    end
    if (overrun_any) begin
      max_lag_next = LagOverrunW;
    end
  end

  // The issue and busy bits come late, so they only select the sums
  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      bursts_plus_one[engine] = bursts_q[engine] + 1'b1;
      busy_plus_one[engine]   = busy_q[engine] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_q     <= '0;
      busy_q       <= '0;
      bursts_q     <= '0;
      busy_cap_q   <= '0;
      bursts_cap_q <= '0;
      max_lag_q    <= '0;
    end else begin
      max_lag_q <= max_lag_next;
      if (decide_q && ctrl_hit_q && wdata_q[CtrlClearCounters]) begin
        cycles_q <= CounterW'(1);
        for (int engine = 0; engine < NumEngines; engine++) begin
          busy_q[engine]   <= CounterW'(engine_busy[engine]);
          bursts_q[engine] <= CounterW'(issue[engine]);
        end
      end else begin
        cycles_q <= cycles_q + 1'b1;
        for (int engine = 0; engine < NumEngines; engine++) begin
          if (engine_busy[engine]) begin
            busy_q[engine] <= busy_plus_one[engine];
          end
          if (issue[engine]) begin
            bursts_q[engine] <= bursts_plus_one[engine];
          end
        end
      end
      if (decide && acc_capture) begin
        busy_cap_q   <= busy_q;
        bursts_cap_q <= bursts_q;
      end
    end
  end

endmodule

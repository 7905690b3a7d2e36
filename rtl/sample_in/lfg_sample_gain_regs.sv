// Gain registers of one band
//
// Writes of GAIN_CFG, GAIN_LIMIT and GAIN_MANUAL are checked on their value
// merged under the strobes and stamped with the block the sample input gives.
// A pending write is handed to the loop, whole, at the next block completion,
// and the loop applies it after the last word of that block. A write still
// pending at a time lost is applied by the loop when it sees the time lost.
module lfg_sample_gain_regs
  import lfg_pkg::*;
  import lfg_sample_gain_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lfg_reg_if.unit reg_bus,

    // Stamps and block progress
    input logic              stamp_ok,
    input logic [BlockW-1:0] stamp_blk,
    input logic              blk_done,
    input logic              time_lost,

    // Configuration towards the loop
    output gain_cfg_t written,
    output logic      stage_valid,
    output gain_cfg_t stage_cfg,
    output logic      lost_apply,

    // Loop state
    input logic                          stage_waiting,
    input logic       [       GainW-1:0] gain_word,
    input gain_mode_e                    mode_in_force,
    input logic       [WindowCountW-1:0] last_count,
    input logic       [  WindowSeqW-1:0] windows_done,
    input logic       [       TickW-1:0] apply_tick,
    input logic                          late_set,
    input logic                          min_set,
    input logic                          max_set
);

  localparam int unsigned OffsetW = 6;
  localparam int unsigned StickyW = 3;
  localparam int unsigned StickyLsb = 16;
  localparam int unsigned TickLowW = 32;
  localparam int unsigned TickHighW = TickW - TickLowW;
  localparam int unsigned StampLowW = 32;

  typedef enum logic [OffsetW-1:0] {
    OFF_CFG      = 6'h10,
    OFF_LIMIT    = 6'h14,
    OFF_MANUAL   = 6'h18,
    OFF_STATUS   = 6'h1c,
    OFF_COUNT    = 6'h20,
    OFF_STAMP_LO = 6'h24,
    OFF_STAMP_HI = 6'h28,
    OFF_TICK_LO  = 6'h2c,
    OFF_TICK_HI  = 6'h30
  } offset_e;

  logic                      ack_q;
  logic                      err_q;
  logic      [     RegW-1:0] rdata_q;
  logic                      access;
  logic      [  OffsetW-1:0] offset;

  gain_cfg_t                 written_q;
  gain_cfg_t                 written_next;
  logic                      pending_q;
  logic                      stage_q;
  logic      [   BlockW-1:0] stamp_q;
  logic      [  StickyW-1:0] sticky_q;
  logic      [  StickyW-1:0] sticky_clear;
  logic      [TickHighW-1:0] tick_high_q;

  logic      [     RegW-1:0] cfg_value;
  logic      [     RegW-1:0] limit_value;
  logic      [     RegW-1:0] manual_value;
  logic      [     RegW-1:0] cfg_merged;
  logic      [     RegW-1:0] limit_merged;
  logic      [     RegW-1:0] manual_merged;
  logic      [     RegW-1:0] read_value;
  logic                      known;
  logic                      stamped;
  logic                      status_write;
  logic                      cfg_bad;
  logic                      limit_bad;
  logic                      stamp_now;
  logic                      take_cfg;
  logic                      take_limit;
  logic                      take_manual;
  logic                      stamped_take;
  logic                      unused_merged;

  assign access = reg_bus.req && !ack_q;
  assign offset = reg_bus.addr[OffsetW-1:0];

  // Register images
  assign cfg_value = {
    written_q.target, 4'b0, written_q.shift, written_q.window, 2'b0, written_q.mode
  };
  assign limit_value = {16'b0, written_q.maximum, written_q.minimum};
  assign manual_value = {24'b0, written_q.manual};

  function automatic logic [RegW-1:0] merge(input logic [RegW-1:0] old, input logic [RegW-1:0] data,
                                            input logic [RegW/8-1:0] strobe);
    logic [RegW-1:0] value;
    for (int index = 0; index < RegW / 8; index++) begin
      value[index*8+:8] = strobe[index] ? data[index*8+:8] : old[index*8+:8];
    end
    return value;
  endfunction

  assign cfg_merged = merge(cfg_value, reg_bus.wdata, reg_bus.wstrb);
  assign limit_merged = merge(limit_value, reg_bus.wdata, reg_bus.wstrb);
  assign manual_merged = merge(manual_value, reg_bus.wdata, reg_bus.wstrb);

  // Bits that hold no field read as zero and ignore writes
  assign unused_merged = ^{cfg_merged[15:12], cfg_merged[3:2], limit_merged[RegW-1:16],
                           manual_merged[RegW-1:8]};

  // Checks of each stamped register on its merged value, side by side so
  // that the write path stays short
  assign cfg_bad = cfg_merged[1:0] == MODE_BAD || cfg_merged[7:4] > WindowLogW'(WindowLogMax);
  assign limit_bad = limit_merged[7:0] > limit_merged[15:8];

  always_comb begin
    written_next = written_q;
    if (take_cfg) begin
      written_next.mode   = gain_mode_e'(cfg_merged[1:0]);
      written_next.window = cfg_merged[7:4];
      written_next.shift  = cfg_merged[11:8];
      written_next.target = cfg_merged[31:16];
    end
    if (take_limit) begin
      written_next.minimum = limit_merged[7:0];
      written_next.maximum = limit_merged[15:8];
    end
    if (take_manual) begin
      written_next.manual = manual_merged[7:0];
    end
  end

  // Decode
  always_comb begin
    read_value = '0;
    known      = 1'b1;
    stamped    = 1'b0;
    unique case (offset)
      OFF_CFG: begin
        read_value = cfg_value;
        stamped    = 1'b1;
      end
      OFF_LIMIT: begin
        read_value = limit_value;
        stamped    = 1'b1;
      end
      OFF_MANUAL: begin
        read_value = manual_value;
        stamped    = 1'b1;
      end
      OFF_STATUS: begin
        read_value = RegW'({
          sticky_q, 5'b0, stage_waiting || stage_q || pending_q, mode_in_force, gain_word
        });
      end
      OFF_COUNT:    read_value = {windows_done, 7'b0, last_count};
      OFF_STAMP_LO: read_value = stamp_q[StampLowW-1:0];
      OFF_STAMP_HI: read_value = RegW'(stamp_q[BlockW-1:StampLowW]);
      OFF_TICK_LO:  read_value = apply_tick[TickLowW-1:0];
      OFF_TICK_HI:  read_value = RegW'(tick_high_q);
      default:      known = 1'b0;
    endcase
  end

  assign status_write = access && reg_bus.write && known && offset == OFF_STATUS;
  assign stamp_now    = access && reg_bus.write && stamp_ok && !time_lost;
  assign take_cfg     = stamp_now && offset == OFF_CFG && !cfg_bad;
  assign take_limit   = stamp_now && offset == OFF_LIMIT && !limit_bad;
  assign take_manual  = stamp_now && offset == OFF_MANUAL;
  assign stamped_take = take_cfg || take_limit || take_manual;

  // Access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= access;
      if (access) begin
        rdata_q <= '0;
        err_q   <= 1'b0;
        if (!known) begin
          err_q <= 1'b1;
        end else if (!reg_bus.write) begin
          rdata_q <= read_value;
        end else if (stamped) begin
          err_q <= !stamped_take;
        end else if (offset != OFF_STATUS) begin
          err_q <= 1'b1;
        end
      end
    end
  end

  // Written values, stamp and pending state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= GainCfgReset;
      pending_q <= 1'b0;
      stamp_q   <= '0;
    end else begin
      written_q <= written_next;
      if (stamped_take) begin
        stamp_q <= stamp_blk;
      end
      if (blk_done || time_lost) begin
        pending_q <= 1'b0;
      end else if (stamped_take) begin
        pending_q <= 1'b1;
      end
    end
  end

  // A write taken in the cycle of a block completion is stamped for the next
  // block and therefore goes with this hand-over. The hand-over is made a
  // cycle later from the written values, which then hold that write and no
  // later one, to keep the write path short.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= 1'b0;
    end else begin
      stage_q <= blk_done && (pending_q || stamped_take);
    end
  end

  assign stage_valid = stage_q;
  assign stage_cfg = written_q;
  assign lost_apply = time_lost && pending_q;
  assign written = written_q;

  // Sticky bits. A set in the cycle of the clearing write wins.
  assign sticky_clear = status_write && reg_bus.wstrb[StickyLsb/8]
      ? reg_bus.wdata[StickyLsb+:StickyW] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= '0;
    end else begin
      sticky_q <= (sticky_q & ~sticky_clear) | {max_set, min_set, late_set};
    end
  end

  // Reading the low half of the tick takes the high half with it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_high_q <= '0;
    end else if (access && !reg_bus.write && offset == OFF_TICK_LO) begin
      tick_high_q <= apply_tick[TickW-1:TickLowW];
    end
  end

  assign reg_bus.ack   = ack_q;
  assign reg_bus.err   = err_q;
  assign reg_bus.rdata = rdata_q;

endmodule

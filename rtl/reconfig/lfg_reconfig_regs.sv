// Registers of the reconfiguration part of every channel window
//
// GUARD_CFG and RESULT are flops per channel. TARGET, DECIDE_PERIOD and the
// rollback block sit in small RAMs, with a flag per channel that says a value
// was written since reset. An access is answered three cycles after its take.
module lfg_reconfig_regs
  import lfg_pkg::*;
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

    // Guard configuration and software snapshots
    output logic [Channels-1:0][7:0] guard_len,
    output logic [Channels-1:0]      guard_ring,
    output logic                     soft_req,
    output logic [   ChanW-1:0]      soft_chan,

    // Channel views
    input logic [  Channels-1:0]                 pending,
    input logic [  Channels-1:0]                 armed,
    input logic [  Channels-1:0]                 switched,
    input logic [  Channels-1:0]                 guard_open,
    input logic [  Channels-1:0]                 soft_snap,
    input logic [  Channels-1:0]                 rollback,
    input logic [  Channels-1:0]                 rate_change,
    input logic [  Channels-1:0][GuardSlotW-1:0] slot,
    input logic [  Channels-1:0]                 slot_held,
    input logic [GuardSlots-1:0][           7:0] slot_count,
    input logic [  Channels-1:0][          14:0] result,

    // Values kept in RAM
    input logic               target_wr,
    input logic [  ChanW-1:0] target_chan,
    input logic [PeriodW-1:0] target_period,
    input logic               decide_wr,
    input logic [  ChanW-1:0] decide_chan,
    input logic [PeriodW-1:0] decide_period,
    input logic               rollback_wr,
    input logic [  ChanW-1:0] rollback_chan,
    input logic [ BlockW-1:0] rollback_block
);

  localparam int unsigned AddrW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned ChanFieldW = 8;
  localparam logic [3:0] ChanWindowPage = 4'h1;
  localparam logic [7:0] GuardLenReset = 8'd4;
  localparam int unsigned ChanPadW = 2 ** ChanW;

  localparam logic [7:0] OffGuardCfg = 8'he0;
  localparam logic [7:0] OffSnapCmd = 8'he4;
  localparam logic [7:0] OffState = 8'he8;
  localparam logic [7:0] OffTarget = 8'hec;
  localparam logic [7:0] OffResult = 8'hf0;
  localparam logic [7:0] OffDecide = 8'hf4;
  localparam logic [7:0] OffRollbackLo = 8'hf8;
  localparam logic [7:0] OffRollbackHi = 8'hfc;

  typedef enum logic [2:0] {
    FROM_FLOPS,
    FROM_TARGET,
    FROM_DECIDE,
    FROM_ROLLBACK_LO,
    FROM_ROLLBACK_HI
  } source_e;

  // Per-channel flops
  logic    [  Channels-1:0][ 7:0] len_q;
  logic    [  Channels-1:0]       ring_q;
  logic    [  Channels-1:0]       target_set_q;
  logic    [  Channels-1:0]       decide_set_q;
  logic    [  Channels-1:0]       rollback_set_q;

  // Access stage
  logic                           take;
  logic                           busy_q;
  logic                           in_window;
  logic    [ChanFieldW-1:0]       chan_field;
  logic                           unused_wdata;
  logic                           access_valid_q;
  logic                           access_write_q;
  logic                           access_bad_q;
  logic    [     ChanW-1:0]       access_chan_q;
  logic    [           7:0]       access_offset_q;
  logic    [           8:0]       access_wdata_q;
  logic    [           8:0]       access_strobe_q;
  logic                           access_snap_q;

  // Select stage
  logic                           select_valid_q;
  logic                           select_write_q;
  logic                           select_bad_q;
  logic    [     ChanW-1:0]       select_chan_q;
  logic    [           7:0]       select_offset_q;
  logic    [           8:0]       select_wdata_q;
  logic    [           8:0]       select_strobe_q;
  logic                           select_snap_q;
  logic    [           7:0]       sel_len_q;
  logic                           sel_ring_q;
  logic                           sel_soft_q;
  logic    [          11:0]       sel_flags_q;
  logic    [      RegW-1:0]       sel_state;
  logic    [          14:0]       sel_result_q;
  logic                           sel_target_set_q;
  logic                           sel_decide_set_q;
  logic                           sel_rollback_set_q;
  logic                           ram_read;

  // Per-channel views padded to a power of two for index mux trees
  logic    [  ChanPadW-1:0][ 7:0] len_padded;
  logic    [  ChanPadW-1:0]       ring_padded;
  logic    [  ChanPadW-1:0]       soft_padded;
  logic    [  ChanPadW-1:0][14:0] result_padded;
  logic    [  ChanPadW-1:0]       target_set_padded;
  logic    [  ChanPadW-1:0]       decide_set_padded;
  logic    [  ChanPadW-1:0]       rollback_set_padded;
  logic    [  ChanPadW-1:0][11:0] flags_padded;

  // Decision stage
  logic                           ack_q;
  logic                           err_q;
  logic    [      RegW-1:0]       rdata_q;
  logic    [           8:0]       merged;
  logic                           acc_err;
  logic    [      RegW-1:0]       acc_rdata;
  source_e                        acc_source;
  logic                           acc_set;
  logic                           acc_guard;
  logic                           acc_snap;
  logic    [      RegW-1:0]       ram_rdata;

  // RAM data
  logic    [   PeriodW-1:0]       target_data;
  logic    [   PeriodW-1:0]       decide_data;
  logic    [    BlockW-1:0]       rollback_data;

  // One access at a time, from the take until its answer
  assign take = req && !busy_q;

  // Only GUARD_CFG and SNAP_CMD take data, from their low bits
  assign unused_wdata = ^{wdata[RegW-1:9], wstrb[RegW/8-1:2]};

  always_comb begin
    in_window  = (addr[ApbAddrW-1:ApbAddrW-4] == ChanWindowPage);
    chan_field = addr[15:8];
    if (chan_field >= ChanFieldW'(Channels)) begin
      in_window = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q         <= 1'b0;
      access_valid_q <= 1'b0;
    end else begin
      if (take) begin
        busy_q <= 1'b1;
      end else if (ack_q) begin
        busy_q <= 1'b0;
      end
      access_valid_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      access_write_q  <= write;
      access_bad_q    <= !in_window || (addr[1:0] != 2'b00);
      access_chan_q   <= chan_field[ChanW-1:0];
      access_offset_q <= addr[7:0];
      access_wdata_q  <= wdata[8:0];
      access_strobe_q <= {wstrb[1], {8{wstrb[0]}}};
      access_snap_q   <= wstrb[0] && wdata[0];
    end
  end

  // Channel views
  always_comb begin
    len_padded          = '0;
    ring_padded         = '0;
    soft_padded         = '0;
    result_padded       = '0;
    target_set_padded   = '0;
    decide_set_padded   = '0;
    rollback_set_padded = '0;
    flags_padded        = '0;
    for (int index = 0; index < Channels; index++) begin
      len_padded[index] = len_q[index];
      ring_padded[index] = ring_q[index];
      soft_padded[index] = soft_snap[index];
      result_padded[index] = result[index];
      target_set_padded[index] = target_set_q[index];
      decide_set_padded[index] = decide_set_q[index];
      rollback_set_padded[index] = rollback_set_q[index];
      flags_padded[index] = {
        slot_held[index],
        slot[index],
        1'b0,
        rate_change[index] && pending[index],
        rollback[index],
        soft_snap[index],
        guard_open[index],
        switched[index] && pending[index],
        armed[index],
        pending[index]
      };
    end
  end

  // Select stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= access_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (access_valid_q) begin
      select_write_q     <= access_write_q;
      select_bad_q       <= access_bad_q;
      select_chan_q      <= access_chan_q;
      select_offset_q    <= access_offset_q;
      select_wdata_q     <= access_wdata_q;
      select_strobe_q    <= access_strobe_q;
      select_snap_q      <= access_snap_q;
      sel_len_q          <= len_padded[access_chan_q];
      sel_ring_q         <= ring_padded[access_chan_q];
      sel_soft_q         <= soft_padded[access_chan_q];
      sel_result_q       <= result_padded[access_chan_q];
      sel_target_set_q   <= target_set_padded[access_chan_q];
      sel_decide_set_q   <= decide_set_padded[access_chan_q];
      sel_rollback_set_q <= rollback_set_padded[access_chan_q];
      sel_flags_q        <= flags_padded[access_chan_q];
    end
  end

  assign ram_read = access_valid_q && !access_write_q &&
      ((access_offset_q == OffTarget) || (access_offset_q == OffDecide) ||
       (access_offset_q == OffRollbackLo) || (access_offset_q == OffRollbackHi));

  // Guard slot count of the selected channel
  always_comb begin
    sel_state = RegW'(sel_flags_q);
    if (sel_flags_q[11]) begin
      sel_state[23:16] = slot_count[sel_flags_q[10:8]];
    end
  end

  // Access decision
  always_comb begin
    acc_err    = 1'b0;
    acc_rdata  = '0;
    acc_source = FROM_FLOPS;
    acc_set    = 1'b0;
    acc_guard  = 1'b0;
    acc_snap   = 1'b0;
    merged     = ({sel_ring_q, sel_len_q} & ~select_strobe_q) | (select_wdata_q & select_strobe_q);
    if (select_bad_q) begin
      acc_err = 1'b1;
    end else begin
      case (select_offset_q)
        OffGuardCfg: begin
          if (select_write_q) begin
            acc_err   = (merged[7:0] == '0);
            acc_guard = !acc_err;
          end else begin
            acc_rdata[8:0] = {sel_ring_q, sel_len_q};
          end
        end
        OffSnapCmd: begin
          if (!select_write_q) begin
            acc_err = 1'b1;
          end else if (select_snap_q) begin
            acc_err  = sel_soft_q;
            acc_snap = !acc_err;
          end
        end
        OffState: begin
          acc_err   = select_write_q;
          acc_rdata = sel_state;
        end
        OffTarget: begin
          acc_err    = select_write_q;
          acc_source = FROM_TARGET;
          acc_set    = sel_target_set_q;
        end
        OffResult: begin
          acc_err          = select_write_q;
          acc_rdata[2:0]   = sel_result_q[2:0];
          acc_rdata[6:4]   = sel_result_q[5:3];
          acc_rdata[8]     = sel_result_q[6];
          acc_rdata[23:16] = sel_result_q[14:7];
        end
        OffDecide: begin
          acc_err    = select_write_q;
          acc_source = FROM_DECIDE;
          acc_set    = sel_decide_set_q;
        end
        OffRollbackLo: begin
          acc_err    = select_write_q;
          acc_source = FROM_ROLLBACK_LO;
          acc_set    = sel_rollback_set_q;
        end
        OffRollbackHi: begin
          acc_err    = select_write_q;
          acc_source = FROM_ROLLBACK_HI;
          acc_set    = sel_rollback_set_q;
        end
        default: acc_err = 1'b1;
      endcase
    end
  end

  always_comb begin
    unique case (acc_source)
      FROM_TARGET:      ram_rdata = acc_set ? target_data : '0;
      FROM_DECIDE:      ram_rdata = acc_set ? decide_data : '0;
      FROM_ROLLBACK_LO: ram_rdata = acc_set ? rollback_data[RegW-1:0] : '0;
      FROM_ROLLBACK_HI: ram_rdata = acc_set ? RegW'(rollback_data[BlockW-1:RegW]) : '0;
      default:          ram_rdata = acc_rdata;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q     <= 1'b0;
      err_q     <= 1'b0;
      rdata_q   <= '0;
      soft_req  <= 1'b0;
      soft_chan <= '0;
    end else begin
      ack_q    <= select_valid_q;
      soft_req <= select_valid_q && acc_snap;
      if (select_valid_q) begin
        err_q     <= acc_err;
        rdata_q   <= (acc_err || select_write_q) ? '0 : ram_rdata;
        soft_chan <= select_chan_q;
      end
    end
  end

  assign ack   = ack_q;
  assign rdata = rdata_q;
  assign err   = err_q;

  // Guard configuration and the RAM flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_q          <= {Channels{GuardLenReset}};
      ring_q         <= '0;
      target_set_q   <= '0;
      decide_set_q   <= '0;
      rollback_set_q <= '0;
    end else begin
      for (int index = 0; index < Channels; index++) begin
        if (select_valid_q && acc_guard && (select_chan_q == ChanW'(index))) begin
          len_q[index]  <= merged[7:0];
          ring_q[index] <= merged[8];
        end
        if (target_wr && (target_chan == ChanW'(index))) begin
          target_set_q[index] <= 1'b1;
        end
        if (decide_wr && (decide_chan == ChanW'(index))) begin
          decide_set_q[index] <= 1'b1;
        end
        if (rollback_wr && (rollback_chan == ChanW'(index))) begin
          rollback_set_q[index] <= 1'b1;
        end
      end
    end
  end

  assign guard_len  = len_q;
  assign guard_ring = ring_q;

  // RAMs
  lfg_ram_2p #(
      .DEPTH(Channels),
      .WIDTH(PeriodW)
  ) u_target_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(AddrW'(access_chan_q)),
      .rd_data(target_data),
      .wr_en  (target_wr),
      .wr_addr(AddrW'(target_chan)),
      .wr_data(target_period)
  );

  lfg_ram_2p #(
      .DEPTH(Channels),
      .WIDTH(PeriodW)
  ) u_decide_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(AddrW'(access_chan_q)),
      .rd_data(decide_data),
      .wr_en  (decide_wr),
      .wr_addr(AddrW'(decide_chan)),
      .wr_data(decide_period)
  );

  lfg_ram_2p #(
      .DEPTH(Channels),
      .WIDTH(BlockW)
  ) u_rollback_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(AddrW'(access_chan_q)),
      .rd_data(rollback_data),
      .wr_en  (rollback_wr),
      .wr_addr(AddrW'(rollback_chan)),
      .wr_data(rollback_block)
  );

endmodule

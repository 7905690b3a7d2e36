// Registers of the reconfiguration part of every channel window
//
// GUARD_CFG and RESULT are flops per channel, TARGET, DECIDE_PERIOD and the
// rollback block sit in small RAMs with a flag per channel that says a value
// was written since reset. An access is taken in one cycle and answered in the
// next, with RAM data read in the taking cycle.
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
  logic    [  Channels-1:0][7:0] len_q;
  logic    [  Channels-1:0]      ring_q;
  logic    [  Channels-1:0]      target_set_q;
  logic    [  Channels-1:0]      decide_set_q;
  logic    [  Channels-1:0]      rollback_set_q;

  // Access
  logic                          take;
  logic                          ack_q;
  logic                          err_q;
  logic    [      RegW-1:0]      rdata_q;
  source_e                       source_q;
  logic                          set_q;
  logic                          in_window;
  logic    [ChanFieldW-1:0]      chan_field;
  logic    [     ChanW-1:0]      chan;
  logic    [           7:0]      offset;
  logic    [           8:0]      strobe_bits;
  logic                          unused_wdata;
  logic    [           8:0]      merged;

  // Decision
  logic                          acc_err;
  logic    [      RegW-1:0]      acc_rdata;
  source_e                       acc_source;
  logic                          acc_set;
  logic                          acc_guard;
  logic                          acc_snap;
  logic                          acc_ram;

  // Addressed channel
  logic    [           7:0]      sel_len;
  logic                          sel_ring;
  logic                          sel_soft;
  logic    [      RegW-1:0]      sel_state;
  logic    [          14:0]      sel_result;
  logic                          sel_target_set;
  logic                          sel_decide_set;
  logic                          sel_rollback_set;

  // RAM data
  logic    [   PeriodW-1:0]      target_data;
  logic    [   PeriodW-1:0]      decide_data;
  logic    [    BlockW-1:0]      rollback_data;

  assign take = req && !ack_q;

  // Only GUARD_CFG and SNAP_CMD take data, from their low bits
  assign unused_wdata = ^{wdata[RegW-1:9], wstrb[RegW/8-1:2]};

  always_comb begin
    in_window  = (addr[ApbAddrW-1:ApbAddrW-4] == ChanWindowPage);
    chan_field = addr[15:8];
    chan       = chan_field[ChanW-1:0];
    offset     = addr[7:0];
    if (chan_field >= ChanFieldW'(Channels)) begin
      in_window = 1'b0;
    end
    strobe_bits = {wstrb[1], {8{wstrb[0]}}};
  end

  always_comb begin
    sel_len          = '0;
    sel_ring         = 1'b0;
    sel_soft         = 1'b0;
    sel_state        = '0;
    sel_result       = '0;
    sel_target_set   = 1'b0;
    sel_decide_set   = 1'b0;
    sel_rollback_set = 1'b0;
    for (int index = 0; index < Channels; index++) begin
      if (chan == ChanW'(index)) begin
        sel_len          = len_q[index];
        sel_ring         = ring_q[index];
        sel_soft         = soft_snap[index];
        sel_result       = result[index];
        sel_target_set   = target_set_q[index];
        sel_decide_set   = decide_set_q[index];
        sel_rollback_set = rollback_set_q[index];
        sel_state[0]     = pending[index];
        sel_state[1]     = armed[index];
        sel_state[2]     = switched[index] && pending[index];
        sel_state[3]     = guard_open[index];
        sel_state[4]     = soft_snap[index];
        sel_state[5]     = rollback[index];
        sel_state[6]     = rate_change[index] && pending[index];
        sel_state[10:8]  = slot[index];
        sel_state[11]    = slot_held[index];
        if (slot_held[index]) begin
          for (int guard = 0; guard < GuardSlots; guard++) begin
            if (slot[index] == GuardSlotW'(guard)) begin
              sel_state[23:16] = slot_count[guard];
            end
          end
        end
      end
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
    acc_ram    = 1'b0;
    merged     = ({sel_ring, sel_len} & ~strobe_bits) | (wdata[8:0] & strobe_bits);
    if (!in_window || (addr[1:0] != 2'b00)) begin
      acc_err = 1'b1;
    end else begin
      case (offset)
        OffGuardCfg: begin
          if (write) begin
            acc_err   = (merged[7:0] == '0);
            acc_guard = !acc_err;
          end else begin
            acc_rdata[8:0] = {sel_ring, sel_len};
          end
        end
        OffSnapCmd: begin
          if (!write) begin
            acc_err = 1'b1;
          end else if (wstrb[0] && wdata[0]) begin
            acc_err  = sel_soft;
            acc_snap = !acc_err;
          end
        end
        OffState: begin
          acc_err   = write;
          acc_rdata = sel_state;
        end
        OffTarget: begin
          acc_err    = write;
          acc_ram    = !write;
          acc_source = FROM_TARGET;
          acc_set    = sel_target_set;
        end
        OffResult: begin
          acc_err          = write;
          acc_rdata[2:0]   = sel_result[2:0];
          acc_rdata[6:4]   = sel_result[5:3];
          acc_rdata[8]     = sel_result[6];
          acc_rdata[23:16] = sel_result[14:7];
        end
        OffDecide: begin
          acc_err    = write;
          acc_ram    = !write;
          acc_source = FROM_DECIDE;
          acc_set    = sel_decide_set;
        end
        OffRollbackLo: begin
          acc_err    = write;
          acc_ram    = !write;
          acc_source = FROM_ROLLBACK_LO;
          acc_set    = sel_rollback_set;
        end
        OffRollbackHi: begin
          acc_err    = write;
          acc_ram    = !write;
          acc_source = FROM_ROLLBACK_HI;
          acc_set    = sel_rollback_set;
        end
        default: acc_err = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q     <= 1'b0;
      err_q     <= 1'b0;
      rdata_q   <= '0;
      source_q  <= FROM_FLOPS;
      set_q     <= 1'b0;
      soft_req  <= 1'b0;
      soft_chan <= '0;
    end else begin
      ack_q    <= take;
      soft_req <= take && acc_snap;
      if (take) begin
        err_q     <= acc_err;
        rdata_q   <= (acc_err || write) ? '0 : acc_rdata;
        source_q  <= (acc_err || write) ? FROM_FLOPS : acc_source;
        set_q     <= acc_set;
        soft_chan <= chan;
      end
    end
  end

  always_comb begin
    unique case (source_q)
      FROM_TARGET:      rdata = set_q ? target_data : '0;
      FROM_DECIDE:      rdata = set_q ? decide_data : '0;
      FROM_ROLLBACK_LO: rdata = set_q ? rollback_data[RegW-1:0] : '0;
      FROM_ROLLBACK_HI: rdata = set_q ? RegW'(rollback_data[BlockW-1:RegW]) : '0;
      default:          rdata = rdata_q;
    endcase
  end

  assign ack = ack_q;
  assign err = err_q;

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
        if (take && acc_guard && (chan == ChanW'(index))) begin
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
      .rd_en  (take && acc_ram),
      .rd_addr(AddrW'(chan)),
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
      .rd_en  (take && acc_ram),
      .rd_addr(AddrW'(chan)),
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
      .rd_en  (take && acc_ram),
      .rd_addr(AddrW'(chan)),
      .rd_data(rollback_data),
      .wr_en  (rollback_wr),
      .wr_addr(AddrW'(rollback_chan)),
      .wr_data(rollback_block)
  );

endmodule

// Gain control of one band, placeholder that holds the reset word
//
// The port holds word 128, the gain page reads its reset values and refuses
// writes, and no window ever ends at a limit.
module lfg_sample_gain
  import lfg_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             smp_clk,
    input logic             smp_rst_n,
    input logic [TickW-1:0] smp_tick,

    input logic              word_valid,
    input logic [ WordW-1:0] word,
    input logic [ TickW-1:0] word_tick,
    input logic              restart,
    input logic              time_lost,
    input logic              blk_done,
    input logic [BlockW-1:0] blk_num,
    input logic              stamp_ok,
    input logic [BlockW-1:0] stamp_blk,

    lfg_reg_if.unit reg_bus,

    output logic       limit_set,
    output logic [7:0] gain
);

  localparam int unsigned OffsetW = 6;
  localparam logic [7:0] ResetWord = 8'd128;

  typedef enum logic [OffsetW-1:0] {
    OFF_GAIN_CFG      = 6'h10,
    OFF_GAIN_LIMIT    = 6'h14,
    OFF_GAIN_MANUAL   = 6'h18,
    OFF_GAIN_STATUS   = 6'h1c,
    OFF_GAIN_COUNT    = 6'h20,
    OFF_GAIN_STAMP_LO = 6'h24,
    OFF_GAIN_STAMP_HI = 6'h28,
    OFF_GAIN_TICK_LO  = 6'h2c,
    OFF_GAIN_TICK_HI  = 6'h30
  } offset_e;

  logic            ack_q;
  logic            err_q;
  logic [RegW-1:0] rdata_q;
  logic            access;
  logic [RegW-1:0] read_value;
  logic            known;
  logic [     7:0] gain_q;
  logic            unused_inputs;

  assign unused_inputs = ^{
    smp_tick,
    word_valid,
    word,
    word_tick,
    restart,
    time_lost,
    blk_done,
    blk_num,
    stamp_ok,
    stamp_blk,
    reg_bus.wdata,
    reg_bus.wstrb,
    reg_bus.addr[ApbAddrW-1:OffsetW]
  };

  // Register page
  assign access = reg_bus.req && !ack_q;

  always_comb begin
    read_value = '0;
    known      = 1'b1;
    unique case (reg_bus.addr[OffsetW-1:0])
      OFF_GAIN_CFG:      read_value = 32'h5555_0560;
      OFF_GAIN_LIMIT:    read_value = 32'h0000_ff00;
      OFF_GAIN_MANUAL:   read_value = RegW'(ResetWord);
      OFF_GAIN_STATUS:   read_value = RegW'(ResetWord);
      OFF_GAIN_COUNT:    read_value = '0;
      OFF_GAIN_STAMP_LO: read_value = '0;
      OFF_GAIN_STAMP_HI: read_value = '0;
      OFF_GAIN_TICK_LO:  read_value = '0;
      OFF_GAIN_TICK_HI:  read_value = '0;
      default:           known = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= access;
      if (access) begin
        err_q   <= reg_bus.write || !known;
        rdata_q <= (reg_bus.write || !known) ? '0 : read_value;
      end
    end
  end

  assign reg_bus.ack   = ack_q;
  assign reg_bus.err   = err_q;
  assign reg_bus.rdata = rdata_q;
  assign limit_set     = 1'b0;

  // Port register
  always_ff @(posedge smp_clk) begin
    if (!smp_rst_n) begin
      gain_q <= ResetWord;
    end
  end

  assign gain = gain_q;

endmodule

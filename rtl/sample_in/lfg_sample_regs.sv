// Sample input register window
module lfg_sample_regs
  import lfg_pkg::*;
#(
    parameter int unsigned WindowLogW = 5,
    parameter int unsigned CountW = 32
) (
    input logic clk,
    input logic rst_n,

    lfg_reg_if.unit reg_bus,

    output logic [WindowLogW-1:0]             window_log,
    output logic                              restart,
    input  logic [  NumBands-1:0][CountW-1:0] count_i,
    input  logic [  NumBands-1:0][CountW-1:0] count_q,
    input  logic [    CountW-1:0]             windows,
    input  logic [  NumBands-1:0]             band_lost
);

  localparam int unsigned OffsetW = 8;
  localparam logic [ApbAddrW-1:OffsetW] WindowPage = 12'h002;
  localparam int unsigned LostW = 16;
  localparam logic [WindowLogW-1:0] WindowLogReset = WindowLogW'(10);
  localparam logic [WindowLogW-1:0] WindowLogMin = WindowLogW'(1);
  localparam logic [WindowLogW-1:0] WindowLogMax = WindowLogW'(20);

  typedef enum logic [OffsetW-1:0] {
    OFF_BAL_CTRL  = 8'h00,
    OFF_BAL_SEQ   = 8'h04,
    OFF_BAL_I_L1  = 8'h08,
    OFF_BAL_Q_L1  = 8'h0c,
    OFF_BAL_I_L5  = 8'h10,
    OFF_BAL_Q_L5  = 8'h14,
    OFF_WORD_LOST = 8'h18
  } offset_e;

  logic                             ack_q;
  logic                             err_q;
  logic [      RegW-1:0]            rdata_q;
  logic                             access;
  logic [   OffsetW-1:0]            offset;
  logic [WindowLogW-1:0]            window_log_q;
  logic [WindowLogW-1:0]            window_log_new;
  logic                             restart_q;
  logic [  NumBands-1:0][LostW-1:0] lost_q;
  logic [      RegW-1:0]            read_value;
  logic                             read_only;
  logic                             known;
  logic                             unused_write_bits;

  assign access = reg_bus.req && !ack_q;
  assign offset = reg_bus.addr[OffsetW-1:0];

  // Only bits 4:0 of any register take a write
  assign unused_write_bits = ^{reg_bus.wdata[RegW-1:WindowLogW], reg_bus.wstrb[RegW/8-1:1]};

  // The window length sits in byte 0
  assign window_log_new = reg_bus.wstrb[0] ? reg_bus.wdata[WindowLogW-1:0] : window_log_q;

  always_comb begin
    read_value = '0;
    read_only  = 1'b1;
    known      = 1'b1;
    unique case (offset)
      OFF_BAL_CTRL: begin
        read_value = RegW'(window_log_q);
        read_only  = 1'b0;
      end
      OFF_BAL_SEQ:   read_value = windows;
      OFF_BAL_I_L1:  read_value = count_i[0];
      OFF_BAL_Q_L1:  read_value = count_q[0];
      OFF_BAL_I_L5:  read_value = count_i[1];
      OFF_BAL_Q_L5:  read_value = count_q[1];
      OFF_WORD_LOST: read_value = {lost_q[1], lost_q[0]};
      default:       known = 1'b0;
    endcase
    if (reg_bus.addr[ApbAddrW-1:OffsetW] != WindowPage) begin
      known = 1'b0;
    end
  end

  // Access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q        <= 1'b0;
      err_q        <= 1'b0;
      rdata_q      <= '0;
      window_log_q <= WindowLogReset;
      restart_q    <= 1'b0;
    end else begin
      ack_q     <= access;
      restart_q <= 1'b0;
      if (access) begin
        rdata_q <= '0;
        err_q   <= 1'b0;
        if (!known) begin
          err_q <= 1'b1;
        end else if (!reg_bus.write) begin
          rdata_q <= read_value;
        end else if (read_only) begin
          err_q <= 1'b1;
        end else if (window_log_new < WindowLogMin || window_log_new > WindowLogMax) begin
          err_q <= 1'b1;
        end else begin
          window_log_q <= window_log_new;
          restart_q    <= 1'b1;
        end
      end
    end
  end

  // Lost-word counters saturate
  for (genvar band = 0; band < NumBands; band++) begin : g_lost
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lost_q[band] <= '0;
      end else if (band_lost[band] && lost_q[band] != '1) begin
        lost_q[band] <= lost_q[band] + 1'b1;
      end
    end
  end

  assign reg_bus.ack   = ack_q;
  assign reg_bus.err   = err_q;
  assign reg_bus.rdata = rdata_q;
  assign window_log    = window_log_q;
  assign restart       = restart_q;

endmodule

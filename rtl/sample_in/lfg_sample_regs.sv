// Sample input register window, with the width pages of both bands
//
// Offsets 0x40-0x4f of each band page are the width registers, and the rest
// of the page goes to the band's gain block, which answers it on its own bus.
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
    input  logic [  NumBands-1:0]             band_lost,

    // Width control
    output logic [NumBands-1:0]             width_write,
    output logic                            width_value,
    input  logic [NumBands-1:0]             width_refused,
    input  logic [NumBands-1:0]             width_written,
    input  logic [NumBands-1:0]             width_two_bit,
    input  logic [NumBands-1:0]             width_pending,
    input  logic [NumBands-1:0]             width_spacing,
    input  logic [NumBands-1:0][BlockW-1:0] width_stamp,

    // Gain pages
    lfg_reg_if.master gain0_bus,
    lfg_reg_if.master gain1_bus
);

  localparam int unsigned OffsetW = 8;
  localparam logic [ApbAddrW-1:OffsetW] WindowPage = 12'h002;
  localparam int unsigned LostW = 16;
  localparam int unsigned PageOffsetW = 6;
  localparam logic [1:0] BandPage0 = 2'b01;
  localparam logic [1:0] BandPage1 = 2'b10;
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

  typedef enum logic [PageOffsetW-1:0] {
    OFF_WIDTH          = 6'h00,
    OFF_WIDTH_STATUS   = 6'h04,
    OFF_WIDTH_STAMP_LO = 6'h08,
    OFF_WIDTH_STAMP_HI = 6'h0c
  } page_offset_e;

  logic                              ack_q;
  logic                              err_q;
  logic [       RegW-1:0]            rdata_q;
  logic                              access;
  logic [    OffsetW-1:0]            offset;
  logic [ WindowLogW-1:0]            window_log_q;
  logic [ WindowLogW-1:0]            window_log_new;
  logic                              restart_q;
  logic [   NumBands-1:0][LostW-1:0] lost_q;
  logic [       RegW-1:0]            read_value;
  logic                              read_only;
  logic                              known;
  logic                              unused_write_bits;
  logic                              in_window;
  logic                              band_page;
  logic                              page_band;
  logic [PageOffsetW-1:0]            page_offset;
  logic                              forward;
  logic                              width_access;

  assign offset            = reg_bus.addr[OffsetW-1:0];
  assign in_window         = reg_bus.addr[ApbAddrW-1:OffsetW] == WindowPage;
  assign band_page         = offset[OffsetW-1:PageOffsetW] inside {BandPage0, BandPage1};
  assign page_band         = offset[OffsetW-1];
  assign page_offset       = offset[PageOffsetW-1:0];

  // Gain registers are answered by the band's gain block
  assign forward           = in_window && band_page && (page_offset[PageOffsetW-1:4] != '0);
  assign access            = reg_bus.req && !ack_q && !forward;

  // Only bits 4:0 of any register take a write
  assign unused_write_bits = ^{reg_bus.wdata[RegW-1:WindowLogW], reg_bus.wstrb[RegW/8-1:1]};

  // The window length sits in byte 0
  assign window_log_new    = reg_bus.wstrb[0] ? reg_bus.wdata[WindowLogW-1:0] : window_log_q;

  always_comb begin
    read_value   = '0;
    read_only    = 1'b1;
    known        = 1'b1;
    width_access = 1'b0;
    if (band_page) begin
      unique case (page_offset)
        OFF_WIDTH: begin
          read_value   = RegW'(width_written[page_band]);
          read_only    = 1'b0;
          width_access = 1'b1;
        end
        OFF_WIDTH_STATUS: begin
          read_value = RegW'({
            width_spacing[page_band], width_pending[page_band], width_two_bit[page_band]
          });
        end
        OFF_WIDTH_STAMP_LO: read_value = width_stamp[page_band][RegW-1:0];
        OFF_WIDTH_STAMP_HI: read_value = RegW'(width_stamp[page_band][BlockW-1:RegW]);
        default: known = 1'b0;
      endcase
    end else begin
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
    end
    if (!in_window) begin
      known = 1'b0;
    end
  end

  // Width writes are stamped in the access cycle
  assign width_value = reg_bus.wstrb[0] ? reg_bus.wdata[0] : width_written[page_band];

  for (genvar band = 0; band < NumBands; band++) begin : g_width
    assign width_write[band] = access && reg_bus.write && known && width_access
        && (page_band == band[0]);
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
        end else if (width_access) begin
          err_q <= width_refused[page_band];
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

  // Forwarding
  assign gain0_bus.req   = reg_bus.req && forward && !page_band;
  assign gain0_bus.write = reg_bus.write;
  assign gain0_bus.addr  = reg_bus.addr;
  assign gain0_bus.wdata = reg_bus.wdata;
  assign gain0_bus.wstrb = reg_bus.wstrb;
  assign gain1_bus.req   = reg_bus.req && forward && page_band;
  assign gain1_bus.write = reg_bus.write;
  assign gain1_bus.addr  = reg_bus.addr;
  assign gain1_bus.wdata = reg_bus.wdata;
  assign gain1_bus.wstrb = reg_bus.wstrb;

  always_comb begin
    reg_bus.ack   = ack_q;
    reg_bus.err   = err_q;
    reg_bus.rdata = rdata_q;
    if (gain0_bus.ack) begin
      reg_bus.ack   = 1'b1;
      reg_bus.err   = gain0_bus.err;
      reg_bus.rdata = gain0_bus.rdata;
    end else if (gain1_bus.ack) begin
      reg_bus.ack   = 1'b1;
      reg_bus.err   = gain1_bus.err;
      reg_bus.rdata = gain1_bus.rdata;
    end
  end
  assign window_log = window_log_q;
  assign restart    = restart_q;

endmodule

// PPS registers in the time window, the input stamp and the TIME class sets
module lfg_time_regs
  import lfg_pkg::*;
  import lfg_time_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lfg_reg_if.unit reg_bus,

    // Settings
    output logic               out_en,
    output logic [OffsetW-1:0] offset,
    output logic [ WidthW-1:0] width,
    output logic [ EpochW-1:0] pps_index,
    output logic               disable_pulse,
    input  logic               time_lost,

    // Schedule state
    input logic             match,
    input logic             target_valid,
    input logic [TickW-1:0] target,
    input logic             queued,
    input logic             late_full,
    input logic             armed,
    input logic             waiting,

    // Report from the sample domain
    input logic        report_valid,
    input report_msg_t report,

    output logic [31:0] time_irq_set
);

  localparam int unsigned WindowW = 8;
  localparam int unsigned PageW = ApbAddrW - WindowW;
  localparam logic [PageW-1:0] TimePage = 12'h005;
  localparam int unsigned ByteW = 8;

  typedef enum logic [WindowW-1:0] {
    OFF_PPS_CTRL      = 8'h00,
    OFF_PPS_OFFSET    = 8'h04,
    OFF_PPS_WIDTH     = 8'h08,
    OFF_PPS_EVERY     = 8'h0c,
    OFF_PPS_INDEX     = 8'h10,
    OFF_PPS_STATUS    = 8'h14,
    OFF_PPS_TARGET_LO = 8'h18,
    OFF_PPS_TARGET_HI = 8'h1c,
    OFF_PPS_IN_LO     = 8'h20,
    OFF_PPS_IN_HI     = 8'h24,
    OFF_PPS_IN_COUNT  = 8'h28,
    OFF_PPS_OUT_COUNT = 8'h2c
  } offset_e;

  // TIME class status bits
  localparam int unsigned SetCaptured = 0;
  localparam int unsigned SetLate = 1;
  localparam int unsigned SetFired = 2;

  logic                        ack_q;
  logic                        err_q;
  logic        [     RegW-1:0] rdata_q;
  logic                        out_en_q;
  logic        [  OffsetW-1:0] offset_q;
  logic        [   WidthW-1:0] width_q;
  logic        [   EveryW-1:0] every_q;
  logic        [   EpochW-1:0] index_q;
  logic                        stopped_q;
  late_cause_e                 cause_q;
  logic        [    TickW-1:0] target_q;
  logic        [    TickW-1:0] stamp_q;
  logic        [TickHighW-1:0] stamp_high_q;
  logic        [         31:0] in_count_q;
  logic        [         31:0] out_count_q;
  logic        [         31:0] set_q;

  logic                        access;
  logic        [  WindowW-1:0] offset_field;
  logic                        in_window;
  logic        [     RegW-1:0] strobe_bits;
  logic        [     RegW-1:0] current;
  logic        [     RegW-1:0] merged;
  logic                        known;
  logic                        writable;
  logic                        write_ok;
  logic        [     RegW-1:0] status_word;
  logic                        late_report;

  assign access = reg_bus.req && !ack_q;
  assign offset_field = reg_bus.addr[WindowW-1:0];
  assign in_window = (reg_bus.addr[1:0] == 2'b00) && (reg_bus.addr[ApbAddrW-1:WindowW] == TimePage);

  always_comb begin
    for (int index = 0; index < RegW / ByteW; index++) begin
      strobe_bits[index*ByteW+:ByteW] = {ByteW{reg_bus.wstrb[index]}};
    end
  end

  assign status_word = RegW'({cause_q, stopped_q, queued, waiting, armed});

  // Decode
  always_comb begin
    current  = '0;
    known    = in_window;
    writable = 1'b0;
    unique case (offset_field)
      OFF_PPS_CTRL: begin
        current  = RegW'(out_en_q);
        writable = 1'b1;
      end
      OFF_PPS_OFFSET: begin
        current  = offset_q;
        writable = 1'b1;
      end
      OFF_PPS_WIDTH: begin
        current  = RegW'(width_q);
        writable = 1'b1;
      end
      OFF_PPS_EVERY: begin
        current  = RegW'(every_q);
        writable = 1'b1;
      end
      OFF_PPS_INDEX: begin
        current  = index_q;
        writable = 1'b1;
      end
      OFF_PPS_STATUS:    current = status_word;
      OFF_PPS_TARGET_LO: current = target_q[TickLowW-1:0];
      OFF_PPS_TARGET_HI: current = RegW'(target_q[TickW-1:TickLowW]);
      OFF_PPS_IN_LO:     current = stamp_q[TickLowW-1:0];
      OFF_PPS_IN_HI:     current = RegW'(stamp_high_q);
      OFF_PPS_IN_COUNT:  current = in_count_q;
      OFF_PPS_OUT_COUNT: current = out_count_q;
      default:           known = 1'b0;
    endcase
  end

  assign merged = (current & ~strobe_bits) | (reg_bus.wdata & strobe_bits);

  // Write rules: the match settings hold still while the output is enabled
  always_comb begin
    write_ok = known && writable;
    unique case (offset_field)
      OFF_PPS_WIDTH: write_ok = write_ok && (merged[WidthW-1:0] != '0);
      OFF_PPS_EVERY: write_ok = write_ok && !out_en_q && (merged[EveryW-1:0] != '0);
      OFF_PPS_INDEX: write_ok = write_ok && !out_en_q;
      default:       ;
    endcase
  end

  // Clearing the enable cancels in the write's own cycle, so a fix in that
  // cycle does not advance the index
  assign disable_pulse = access && reg_bus.write && write_ok && (offset_field == OFF_PPS_CTRL) &&
      out_en_q && !merged[0];

  // Access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q        <= 1'b0;
      err_q        <= 1'b0;
      rdata_q      <= '0;
      out_en_q     <= 1'b0;
      offset_q     <= '0;
      width_q      <= WidthReset;
      every_q      <= EveryReset;
      index_q      <= '0;
      stopped_q    <= 1'b0;
      stamp_high_q <= '0;
    end else begin
      ack_q <= access;
      if (access) begin
        rdata_q <= '0;
        err_q   <= 1'b0;
        if (!known) begin
          err_q <= 1'b1;
        end else if (!reg_bus.write) begin
          rdata_q <= current;
          if (offset_field == OFF_PPS_IN_LO) begin
            stamp_high_q <= stamp_q[TickW-1:TickLowW];
          end
        end else if (!write_ok) begin
          err_q <= 1'b1;
        end else begin
          unique case (offset_field)
            OFF_PPS_CTRL: begin
              out_en_q  <= merged[0];
              stopped_q <= 1'b0;
            end
            OFF_PPS_OFFSET: offset_q <= merged;
            OFF_PPS_WIDTH:  width_q <= merged[WidthW-1:0];
            OFF_PPS_EVERY:  every_q <= merged[EveryW-1:0];
            OFF_PPS_INDEX:  index_q <= merged;
            default:        ;
          endcase
        end
      end

      // Time lost wins over a write in the same cycle
      if (time_lost) begin
        out_en_q  <= 1'b0;
        stopped_q <= 1'b1;
      end
      if (match) begin
        index_q <= index_q + EpochW'(every_q);
      end
    end
  end

  // Schedule and report state
  assign late_report = late_full || (report_valid && (report.late_passed || report.late_full));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cause_q     <= LATE_NONE;
      target_q    <= '0;
      stamp_q     <= '0;
      in_count_q  <= '0;
      out_count_q <= '0;
      set_q       <= '0;
    end else begin
      set_q <= '0;
      if (target_valid) begin
        target_q <= target;
      end
      if (late_full || (report_valid && report.late_full)) begin
        cause_q <= LATE_FULL;
      end else if (report_valid && report.late_passed) begin
        cause_q <= LATE_PASSED;
      end
      if (report_valid && report.stamp_valid) begin
        stamp_q    <= report.stamp;
        in_count_q <= in_count_q + 1'b1;
      end
      if (report_valid && report.fired) begin
        out_count_q <= out_count_q + 1'b1;
      end
      set_q[SetCaptured] <= report_valid && report.stamp_valid;
      set_q[SetLate]     <= late_report;
      set_q[SetFired]    <= report_valid && report.fired;
    end
  end

  assign reg_bus.ack   = ack_q;
  assign reg_bus.err   = err_q;
  assign reg_bus.rdata = rdata_q;

  assign out_en        = out_en_q;
  assign offset        = offset_q;
  assign width         = width_q;
  assign pps_index     = index_q;
  assign time_irq_set  = set_q;

endmodule

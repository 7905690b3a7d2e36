// Global registers and the interrupt block
//
// Software reaches these through a local port that answers in the cycle of the
// access, so the APB slave registers the answer for its access phase. Each
// class keeps sticky status bits and an enable.
module lfg_regs_global
  import lfg_pkg::*;
#(
    parameter int unsigned LocalOffsetW = 9
) (
    input logic clk,
    input logic rst_n,

    // Local access
    input  logic                    access,
    input  logic                    write,
    input  logic [LocalOffsetW-1:0] offset,
    input  logic [        RegW-1:0] wdata,
    input  logic [      RegW/8-1:0] wstrb,
    output logic [        RegW-1:0] rdata,
    output logic                    err,

    // Hardware sets and receiver time
    input logic [           31:0] epoch_set,
    input logic [           31:0] snap_set,
    input logic [           31:0] acq_set,
    input logic [           31:0] time_set,
    input logic [           31:0] err_set,
    input logic [NumChannels-1:0] chan_set,
    input logic [      TickW-1:0] wr_tick,
    input logic                   time_valid,
    input logic                   time_lost,

    // Interrupts, indexed by irq_class_e
    output logic [NumIrqClasses-1:0] irq
);

  localparam int unsigned PendingWords = 3;
  // Word index 3 decodes to nothing, but the read mux still covers it
  localparam int unsigned PaddedW = 4 * RegW;
  localparam int unsigned TickHighW = TickW - RegW;

  localparam logic [RegW-1:0] IdValue = 32'h4c46_4711;
  localparam logic [RegW-1:0] BuildValue = {
    12'h000, 4'(AcqSnapshotMs), 8'(AcqLanes / 8), 8'(NumChannels)
  };

  // Implemented status bits per class
  localparam logic [NumIrqClasses-1:0][RegW-1:0] ClassBits = {
    32'h0000_00ff,  // error
    32'h0000_0007,  // time
    32'h0000_0001,  // channel (enable only)
    32'h0000_007f,  // acquisition
    32'h0000_001f,  // snapshot
    32'h0000_0007  // epoch
  };

  typedef enum logic [LocalOffsetW-1:0] {
    OFF_ID          = 9'h000,
    OFF_BUILD       = 9'h004,
    OFF_SCRATCH     = 9'h008,
    OFF_TICK_LO     = 9'h00c,
    OFF_TICK_HI     = 9'h010,
    OFF_TIME_STATUS = 9'h014
  } global_offset_e;

  localparam logic [LocalOffsetW-1:0] ClassBase = 9'h100;
  localparam logic [LocalOffsetW-1:0] PendingBase = 9'h140;
  localparam logic [LocalOffsetW-1:0] MaskBase = 9'h150;

  logic [         RegW-1:0]           scratch_q;
  logic [    TickHighW-1:0]           tick_high_q;
  logic                               time_valid_q;
  logic                               lost_flag_q;
  logic [NumIrqClasses-1:0][RegW-1:0] status_q;
  logic [NumIrqClasses-1:0][RegW-1:0] enable_q;
  logic [NumIrqClasses-1:0][RegW-1:0] set_bits;
  logic [  NumChannels-1:0]           pending_q;
  logic [  NumChannels-1:0]           mask_q;
  logic [      PaddedW-1:0]           pending_wide;
  logic [      PaddedW-1:0]           mask_wide;
  logic [NumIrqClasses-1:0]           irq_q;
  logic                               chan_summary;

  logic [         RegW-1:0]           write_bits;
  logic                               write_ok;
  logic                               is_class;
  logic                               is_pending;
  logic                               is_mask;
  logic [              2:0]           class_index;
  logic                               class_enable;
  logic [              1:0]           word_index;
  logic                               word_valid;
  logic [         RegW-1:0]           read_value;
  logic                               read_only;
  logic                               known;

  for (genvar byte_index = 0; byte_index < RegW / 8; byte_index++) begin : g_strobe
    assign write_bits[byte_index*8+:8] = {8{wstrb[byte_index]}};
  end

  assign pending_wide = PaddedW'(pending_q);
  assign mask_wide    = PaddedW'(mask_q);
  assign chan_summary = |(pending_q & mask_q);

  // Decode
  assign is_class     = offset[LocalOffsetW-1:6] == ClassBase[LocalOffsetW-1:6];
  assign class_index  = offset[5:3];
  assign class_enable = offset[2];
  assign is_pending   = offset[LocalOffsetW-1:4] == PendingBase[LocalOffsetW-1:4];
  assign is_mask      = offset[LocalOffsetW-1:4] == MaskBase[LocalOffsetW-1:4];
  assign word_index   = offset[3:2];
  assign word_valid   = word_index < 2'(PendingWords);

  always_comb begin
    read_value = '0;
    read_only  = 1'b0;
    known      = 1'b1;
    if (is_class) begin
      if (class_index >= 3'(NumIrqClasses)) begin
        known = 1'b0;
      end else if (class_enable) begin
        read_value = enable_q[class_index];
      end else if (class_index == IRQ_CHANNEL) begin
        read_value = RegW'(chan_summary);
        read_only  = 1'b1;
      end else begin
        read_value = status_q[class_index];
      end
    end else if (is_pending || is_mask) begin
      known = word_valid;
      read_value = is_pending ? pending_wide[word_index*RegW+:RegW]
          : mask_wide[word_index*RegW+:RegW];
    end else begin
      read_only = 1'b1;
      unique case (offset)
        OFF_ID:          read_value = IdValue;
        OFF_BUILD:       read_value = BuildValue;
        OFF_SCRATCH: begin
          read_value = scratch_q;
          read_only  = 1'b0;
        end
        OFF_TICK_LO:     read_value = wr_tick[RegW-1:0];
        OFF_TICK_HI:     read_value = RegW'(tick_high_q);
        OFF_TIME_STATUS: read_value = RegW'({lost_flag_q, time_valid});
        default:         known = 1'b0;
      endcase
    end
  end

  assign err      = access && (!known || (write && read_only));
  assign rdata    = write ? '0 : read_value;
  assign write_ok = access && write && known && !read_only;

  // Global registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scratch_q    <= '0;
      tick_high_q  <= '0;
      time_valid_q <= 1'b0;
      lost_flag_q  <= 1'b0;
    end else begin
      time_valid_q <= time_valid;
      if (write_ok && offset == OFF_SCRATCH) begin
        scratch_q <= (scratch_q & ~write_bits) | (wdata & write_bits);
      end
      if (access && !write && offset == OFF_TICK_LO) begin
        tick_high_q <= wr_tick[TickW-1:RegW];
      end
      if (time_lost) begin
        lost_flag_q <= 1'b1;
      end else if (time_valid && !time_valid_q) begin
        lost_flag_q <= 1'b0;
      end
    end
  end

  // Class status and enables. A hardware set in the cycle of a
  // write-one-to-clear wins.
  assign set_bits = {err_set, time_set, 32'h0, acq_set, snap_set, epoch_set} & ClassBits;

  for (genvar class_id = 0; class_id < NumIrqClasses; class_id++) begin : g_class
    logic class_hit;
    assign class_hit = write_ok && is_class && class_index == 3'(class_id);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        status_q[class_id] <= '0;
        enable_q[class_id] <= '0;
      end else begin
        if (class_hit && !class_enable) begin
          status_q[class_id] <= (status_q[class_id] & ~(wdata & write_bits)) | set_bits[class_id];
        end else begin
          status_q[class_id] <= status_q[class_id] | set_bits[class_id];
        end
        if (class_hit && class_enable) begin
          enable_q[class_id] <= ((enable_q[class_id] & ~write_bits) | (wdata & write_bits))
              & ClassBits[class_id];
        end
      end
    end
  end

  // Channel pending and mask, summarized by the channel class
  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
    localparam int unsigned Word = chan / RegW;
    localparam int unsigned Bit = chan % RegW;
    logic pending_hit;
    logic mask_hit;
    assign pending_hit = write_ok && is_pending && word_index == 2'(Word);
    assign mask_hit    = write_ok && is_mask && word_index == 2'(Word);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_q[chan] <= 1'b0;
        mask_q[chan]    <= 1'b0;
      end else begin
        if (chan_set[chan]) begin
          pending_q[chan] <= 1'b1;
        end else if (pending_hit && wdata[Bit] && write_bits[Bit]) begin
          pending_q[chan] <= 1'b0;
        end
        if (mask_hit && write_bits[Bit]) begin
          mask_q[chan] <= wdata[Bit];
        end
      end
    end
  end

  // Outputs, each the registered OR of its class's enabled bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= '0;
    end else begin
      for (int class_id = 0; class_id < NumIrqClasses; class_id++) begin
        if (class_id == int'(IRQ_CHANNEL)) begin
          irq_q[class_id] <= enable_q[class_id][0] && chan_summary;
        end else begin
          irq_q[class_id] <= |(status_q[class_id] & enable_q[class_id]);
        end
      end
    end
  end

  assign irq = irq_q;

endmodule

// Epoch generator, sequencer and restore slot registers
module lfg_meas_regs
  import lfg_pkg::*;
  import lfg_meas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lfg_reg_if.unit reg_bus,

    // Grid settings and state
    output logic                  enable,
    output logic [PeriodIntW-1:0] period_int,
    output logic [     FracW-1:0] period_frac,
    output logic [     TickW-1:0] first_tick,
    output logic                  step_pend,
    output logic [     StepW-1:0] step_ticks,
    input  logic                  step_taken,
    input  logic                  enable_clear,
    input  logic                  arm_refused,
    input  logic                  lost_stop,
    input  logic                  pend_valid,
    input  logic [     TickW-1:0] pend_tick,
    input  logic [    EpochW-1:0] next_index,
    input  logic [SlotCountW-1:0] slots_used,
    input  logic [          31:0] published,
    input  logic [          31:0] dropped,

    // Sequencer
    output logic                    cmd_valid,
    output logic        [ChanW-1:0] cmd_chan,
    output logic                    cmd_restore,
    output image_t                  image,
    input  logic                    seq_busy,
    input  seq_result_t             seq_result
);

  localparam int unsigned OffsetW = 8;
  localparam int unsigned PageW = ApbAddrW - OffsetW;
  localparam logic [PageW-1:0] GridPage = 12'h004;
  localparam logic [PageW-1:0] SlotPage = 12'h008;
  localparam int unsigned ByteW = 8;
  localparam int unsigned KindBit = 8;
  localparam logic [StepW-1:0] StepLimit = StepW'(StepMax);

  typedef enum logic [OffsetW-1:0] {
    OFF_EPOCH_CTRL     = 8'h00,
    OFF_EPOCH_PERIOD   = 8'h04,
    OFF_EPOCH_FRAC     = 8'h08,
    OFF_EPOCH_FIRST_LO = 8'h0c,
    OFF_EPOCH_FIRST_HI = 8'h10,
    OFF_GRID_STATUS    = 8'h14,
    OFF_NEXT_INDEX     = 8'h18,
    OFF_NEXT_TICK_LO   = 8'h1c,
    OFF_NEXT_TICK_HI   = 8'h20,
    OFF_PUBLISHED      = 8'h24,
    OFF_DROPPED        = 8'h28,
    OFF_GRID_STEP      = 8'h2c,
    OFF_SEQ_CMD        = 8'h40,
    OFF_SEQ_STATUS     = 8'h44,
    OFF_SEQ_STAMP_LO   = 8'h48,
    OFF_SEQ_STAMP_HI   = 8'h4c,
    OFF_SEQ_EPOCH      = 8'h50
  } offset_e;

  logic                    ack_q;
  logic                    err_q;
  logic   [      RegW-1:0] rdata_q;
  logic                    enable_q;
  logic   [PeriodIntW-1:0] period_q;
  logic   [     FracW-1:0] frac_q;
  logic   [     TickW-1:0] first_q;
  logic                    refused_q;
  logic                    stopped_q;
  logic                    step_pend_q;
  logic   [     StepW-1:0] step_q;
  logic                    cmd_valid_q;
  logic   [     ChanW-1:0] cmd_chan_q;
  logic                    cmd_restore_q;
  image_t                  image_q;

  logic                    access;
  logic   [   OffsetW-1:0] offset;
  logic   [     PageW-1:0] page;
  logic                    aligned;
  logic                    locked;
  logic   [      RegW-1:0] current;
  logic   [      RegW-1:0] merged;
  logic   [      RegW-1:0] strobe_bits;
  logic   [      RegW-1:0] read_value;
  logic                    known;
  logic                    writable;
  logic                    write_ok;
  logic                    slot_word;
  logic   [ ImageIdxW-1:0] slot_index;
  logic   [      RegW-1:0] image_mask;
  logic   [      RegW-1:0] grid_status;
  logic   [      RegW-1:0] seq_status;
  logic                    step_in_range;

  assign access     = reg_bus.req && !ack_q;
  assign offset     = reg_bus.addr[OffsetW-1:0];
  assign page       = reg_bus.addr[ApbAddrW-1:OffsetW];
  assign aligned    = (reg_bus.addr[1:0] == 2'b00);
  assign locked     = seq_busy || cmd_valid_q;
  assign slot_index = ImageIdxW'(offset[OffsetW-1:2]);
  assign slot_word  = (page == SlotPage) && (offset[OffsetW-1:2] < (OffsetW - 2)'(ImageWords));


  always_comb begin
    for (int index = 0; index < RegW / ByteW; index++) begin
      strobe_bits[index*ByteW+:ByteW] = {ByteW{reg_bus.wstrb[index]}};
    end
  end

  // Implemented bits of the narrow slot words
  always_comb begin
    unique case (slot_index)
      ImageIdxW'(ImgTsrcHi): image_mask = RegW'({TickHighW{1'b1}});
      ImageIdxW'(ImgChip):   image_mask = RegW'({ChipW{1'b1}});
      ImageIdxW'(ImgSec):    image_mask = RegW'({SecIdxW{1'b1}});
      ImageIdxW'(ImgFlags):  image_mask = RegW'(1);
      default:               image_mask = '1;
    endcase
  end

  assign grid_status = RegW'({slots_used, step_pend_q, stopped_q, refused_q, pend_valid});

  assign seq_status = RegW'({
    seq_result.chan, 7'h0, seq_result.kind, 3'h0, seq_result.cause, seq_result.failed, seq_busy
  });

  always_comb begin
    read_value = '0;
    current    = '0;
    known      = aligned;
    writable   = 1'b0;
    if (page == GridPage) begin
      unique case (offset)
        OFF_EPOCH_CTRL: begin
          current  = RegW'(enable_q);
          writable = 1'b1;
        end
        OFF_EPOCH_PERIOD: begin
          current  = RegW'(period_q);
          writable = 1'b1;
        end
        OFF_EPOCH_FRAC: begin
          current  = frac_q;
          writable = 1'b1;
        end
        OFF_EPOCH_FIRST_LO: begin
          current  = first_q[31:0];
          writable = 1'b1;
        end
        OFF_EPOCH_FIRST_HI: begin
          current  = RegW'(first_q[TickW-1:32]);
          writable = 1'b1;
        end
        OFF_GRID_STATUS:  current = grid_status;
        OFF_NEXT_INDEX:   current = next_index;
        OFF_NEXT_TICK_LO: current = pend_tick[31:0];
        OFF_NEXT_TICK_HI: current = RegW'(pend_tick[TickW-1:32]);
        OFF_PUBLISHED:    current = published;
        OFF_DROPPED:      current = dropped;
        OFF_GRID_STEP: begin
          current  = RegW'(step_q);
          writable = 1'b1;
        end
        OFF_SEQ_CMD:      writable = 1'b1;
        OFF_SEQ_STATUS:   current = seq_status;
        OFF_SEQ_STAMP_LO: current = seq_result.stamp[31:0];
        OFF_SEQ_STAMP_HI: current = RegW'(seq_result.stamp[BlockW-1:32]);
        OFF_SEQ_EPOCH:    current = seq_result.next_epoch;
        default:          known = 1'b0;
      endcase
    end else if (slot_word) begin
      for (int word = 0; word < ImageWords; word++) begin
        if (slot_index == ImageIdxW'(word)) begin
          current = image_q[word];
        end
      end
      writable = 1'b1;
    end else begin
      known = 1'b0;
    end
    read_value = current;
  end

  assign merged = (current & ~strobe_bits) | (reg_bus.wdata & strobe_bits);
  assign step_in_range = (merged[StepW-1:0] <= StepLimit) || (merged[StepW-1:0] >= -StepLimit);

  // Write rules
  always_comb begin
    write_ok = known && writable;
    if (page == GridPage) begin
      if (offset == OFF_EPOCH_PERIOD) begin
        write_ok = write_ok && (merged >= PeriodMin) && (merged <= PeriodMax);
      end
      if (offset == OFF_GRID_STEP) begin
        write_ok = write_ok && !step_pend_q && step_in_range;
      end
      if (offset == OFF_SEQ_CMD) begin
        write_ok = write_ok && !locked &&
            (!reg_bus.wstrb[0] || (reg_bus.wdata[ChanW-1:0] < ChanW'(NumChannels)));
      end
    end else begin
      write_ok = write_ok && !locked;
    end
  end

  // Access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q         <= 1'b0;
      err_q         <= 1'b0;
      rdata_q       <= '0;
      enable_q      <= 1'b0;
      period_q      <= PeriodIntW'(PeriodMin);
      frac_q        <= '0;
      first_q       <= '0;
      refused_q     <= 1'b0;
      stopped_q     <= 1'b0;
      step_pend_q   <= 1'b0;
      step_q        <= '0;
      cmd_valid_q   <= 1'b0;
      cmd_chan_q    <= '0;
      cmd_restore_q <= 1'b0;
      image_q       <= '0;
    end else begin
      ack_q       <= access;
      cmd_valid_q <= 1'b0;
      if (access) begin
        rdata_q <= '0;
        err_q   <= 1'b0;
        if (!known) begin
          err_q <= 1'b1;
        end else if (!reg_bus.write) begin
          if (page == GridPage && offset == OFF_SEQ_CMD) begin
            err_q <= 1'b1;
          end else begin
            rdata_q <= read_value;
          end
        end else if (!write_ok) begin
          err_q <= 1'b1;
        end else if (page == GridPage) begin
          unique case (offset)
            OFF_EPOCH_CTRL: begin
              enable_q  <= merged[0];
              refused_q <= 1'b0;
              stopped_q <= 1'b0;
            end
            OFF_EPOCH_PERIOD:   period_q <= PeriodIntW'(merged);
            OFF_EPOCH_FRAC:     frac_q <= merged;
            OFF_EPOCH_FIRST_LO: first_q[31:0] <= merged;
            OFF_EPOCH_FIRST_HI: first_q[TickW-1:32] <= merged[TickHighW-1:0];
            OFF_GRID_STEP: begin
              step_q      <= merged[StepW-1:0];
              step_pend_q <= 1'b1;
            end
            OFF_SEQ_CMD: begin
              if (reg_bus.wstrb[0]) begin
                cmd_valid_q   <= 1'b1;
                cmd_chan_q    <= reg_bus.wdata[ChanW-1:0];
                cmd_restore_q <= reg_bus.wstrb[KindBit/ByteW] && reg_bus.wdata[KindBit];
              end
            end
            default:            ;
          endcase
        end else begin
          for (int word = 0; word < ImageWords; word++) begin
            if (slot_index == ImageIdxW'(word)) begin
              image_q[word] <= merged & image_mask;
            end
          end
        end
      end

      // The grid's own stop wins over a write in the same cycle
      if (enable_clear) begin
        enable_q <= 1'b0;
      end
      if (arm_refused) begin
        refused_q <= 1'b1;
      end
      if (lost_stop) begin
        stopped_q <= 1'b1;
      end
      if (step_taken || lost_stop) begin
        step_pend_q <= 1'b0;
      end
    end
  end

  assign reg_bus.ack   = ack_q;
  assign reg_bus.err   = err_q;
  assign reg_bus.rdata = rdata_q;

  assign enable        = enable_q;
  assign period_int    = period_q;
  assign period_frac   = frac_q;
  assign first_tick    = first_q;
  assign step_pend     = step_pend_q;
  assign step_ticks    = step_q;
  assign cmd_valid     = cmd_valid_q;
  assign cmd_chan      = cmd_chan_q;
  assign cmd_restore   = cmd_restore_q;
  assign image         = image_q;

endmodule

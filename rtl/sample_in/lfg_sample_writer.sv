// Ring writer that checks each band's word tags and writes word pairs into the rings
//
// Each band's FIFO head is taken into a holding register, and the pair is
// written only when both tags equal the expected tick. A tag out of sequence
// enters the time-lost state, and the run restarts once both bands hold the
// same block-aligned tag, with block numbering taken from that tag.
module lfg_sample_writer
  import lfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FIFO heads
    input  logic [NumBands-1:0]                  head_valid,
    output logic [NumBands-1:0]                  head_pop,
    input  logic [NumBands-1:0][SampleFifoW-1:0] head_data,

    // Ring write
    output logic                            ring_we,
    output logic [RingAddrW-1:0]            ring_addr,
    output logic [ NumBands-1:0][WordW-1:0] ring_wdata,
    output logic [    TickW-1:0]            ring_tick,
    output logic                            ring_restart,

    // Progress and faults
    output logic                 time_valid,
    output logic                 word_done,
    output logic                 blk_done,
    output logic [   BlockW-1:0] blk_num,
    output logic [RingSlotW-1:0] blk_slot,
    output logic [    TickW-1:0] wr_tick,
    output logic                 time_lost,
    output logic [ NumBands-1:0] band_lost
);

  localparam int unsigned SampleInWordW = $clog2(SamplesPerWord);
  localparam int unsigned TickLowW = 32;
  localparam int unsigned TickHighW = TickW - TickLowW;
  localparam logic [WordInBlockW-1:0] LastWord = WordInBlockW'(WordsPerBlock - 1);
  localparam logic [RingSlotW-1:0] LastSlot = RingSlotW'(RingBlocks - 1);
  localparam logic [TickLowW:0] WordTicks = (TickLowW + 1)'(SamplesPerWord);
  localparam logic [NumBands-1:0] OnlyBand0 = NumBands'(1);
  localparam logic [NumBands-1:0] OnlyBand1 = NumBands'(2);

  typedef enum logic [2:0] {
    ST_WAIT,
    ST_ORDER_LOW,
    ST_ORDER_HIGH,
    ST_NEXT_LOW,
    ST_NEXT_HIGH,
    ST_WRITE
  } state_e;

  state_e                               state_q;
  logic                                 synced_q;
  logic   [    NumBands-1:0]            hold_valid_q;
  logic   [    NumBands-1:0][TickW-1:0] hold_tag_q;
  logic   [    NumBands-1:0][WordW-1:0] hold_word_q;
  logic   [    NumBands-1:0]            hold_drop;
  logic   [    NumBands-1:0]            in_sequence;
  logic   [    NumBands-1:0]            aligned;
  logic                                 both_held;
  logic                                 tags_equal;
  logic   [       TickW-1:0]            expected_q;
  logic   [    TickLowW-1:0]            next_low_q;
  logic                                 next_carry_q;
  logic   [   TickHighW-1:0]            next_high_q;
  logic   [      TickLowW:0]            next_low_sum;
  logic   [      TickLowW:0]            order_low_diff;
  logic                                 order_borrow_q;
  logic   [   TickHighW-1:0]            order_high_diff;
  logic   [   RingSlotW-1:0]            slot_q;
  logic   [WordInBlockW-1:0]            word_index;

  logic                                 word_done_q;
  logic                                 blk_done_q;
  logic   [      BlockW-1:0]            blk_num_q;
  logic   [   RingSlotW-1:0]            blk_slot_q;
  logic   [       TickW-1:0]            wr_tick_q;
  logic                                 time_lost_q;
  logic   [    NumBands-1:0]            band_lost_q;

  // Holding registers
  assign head_pop = head_valid & ~hold_valid_q;

  for (genvar band = 0; band < NumBands; band++) begin : g_hold
    assign in_sequence[band] = hold_tag_q[band] == expected_q;
    assign aligned[band]     = hold_tag_q[band][SampleInBlockW-1:0] == '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_valid_q[band] <= 1'b0;
      end else if (head_pop[band]) begin
        hold_valid_q[band] <= 1'b1;
      end else if (hold_drop[band] || (state_q == ST_WRITE)) begin
        hold_valid_q[band] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (head_pop[band]) begin
        hold_tag_q[band]  <= head_data[band][WordW+:TickW];
        hold_word_q[band] <= head_data[band][WordW-1:0];
      end
    end
  end

  assign both_held = &hold_valid_q;
  assign tags_equal = hold_tag_q[0] == hold_tag_q[1];

  // Tick adds and order compare, one half per cycle. Ticks are 48 bits, so
  // each add and compare on them is split into a low and a high stage. A pair
  // arrives every 704 cycles, so the extra cycles cost nothing.
  assign next_low_sum = {1'b0, hold_tag_q[0][TickLowW-1:0]} + WordTicks;
  assign order_low_diff = {1'b0, hold_tag_q[0][TickLowW-1:0]} - {1'b0, hold_tag_q[1][TickLowW-1:0]};
  assign order_high_diff = hold_tag_q[0][TickW-1:TickLowW] - hold_tag_q[1][TickW-1:TickLowW]
      - TickHighW'(order_borrow_q);

  always_ff @(posedge clk) begin
    if (state_q == ST_NEXT_LOW) begin
      next_low_q   <= next_low_sum[TickLowW-1:0];
      next_carry_q <= next_low_sum[TickLowW];
    end
    if (state_q == ST_NEXT_HIGH) begin
      next_high_q <= hold_tag_q[0][TickW-1:TickLowW] + TickHighW'(next_carry_q);
    end
    if (state_q == ST_ORDER_LOW) begin
      order_borrow_q <= order_low_diff[TickLowW];
    end
  end

  // Sequencing
  always_comb begin
    hold_drop = '0;
    if (state_q == ST_WAIT && !synced_q) begin
      hold_drop = hold_valid_q & ~aligned;
    end
    if (state_q == ST_ORDER_HIGH) begin
      hold_drop = order_high_diff[TickHighW-1] ? OnlyBand0 : OnlyBand1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= ST_WAIT;
      synced_q    <= 1'b0;
      time_lost_q <= 1'b0;
      band_lost_q <= '0;
    end else begin
      time_lost_q <= 1'b0;
      band_lost_q <= '0;
      unique case (state_q)
        ST_WAIT: begin
          if (synced_q && both_held) begin
            if (&in_sequence) begin
              state_q <= ST_NEXT_LOW;
            end else begin
              synced_q    <= 1'b0;
              time_lost_q <= 1'b1;
              // A band counts as lost only when the other one was in sequence
              band_lost_q <= ~in_sequence & {in_sequence[0], in_sequence[1]};
            end
          end else if (!synced_q && both_held && (&aligned)) begin
            state_q <= tags_equal ? ST_NEXT_LOW : ST_ORDER_LOW;
          end
        end
        ST_ORDER_LOW: state_q <= ST_ORDER_HIGH;
        ST_ORDER_HIGH: state_q <= ST_WAIT;
        ST_NEXT_LOW: state_q <= ST_NEXT_HIGH;
        ST_NEXT_HIGH: state_q <= ST_WRITE;
        ST_WRITE: begin
          state_q  <= ST_WAIT;
          synced_q <= 1'b1;
        end
        default: state_q <= ST_WAIT;
      endcase
    end
  end

  // Ring write
  assign word_index   = hold_tag_q[0][SampleInBlockW-1:SampleInWordW];
  assign ring_we      = state_q == ST_WRITE;
  assign ring_addr    = {slot_q, word_index};
  assign ring_wdata   = hold_word_q;
  assign ring_tick    = hold_tag_q[0];
  assign ring_restart = !synced_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q      <= '0;
      word_done_q <= 1'b0;
      blk_done_q  <= 1'b0;
      blk_num_q   <= '0;
      blk_slot_q  <= '0;
      wr_tick_q   <= '0;
      expected_q  <= '0;
    end else begin
      word_done_q <= ring_we;
      blk_done_q  <= ring_we && (word_index == LastWord);
      if (ring_we) begin
        wr_tick_q  <= {next_high_q, next_low_q};
        expected_q <= {next_high_q, next_low_q};
        if (word_index == LastWord) begin
          blk_num_q  <= hold_tag_q[0][TickW-1:SampleInBlockW];
          blk_slot_q <= slot_q;
          slot_q     <= (slot_q == LastSlot) ? '0 : slot_q + 1'b1;
        end
      end
    end
  end

  assign time_valid = synced_q;
  assign word_done  = word_done_q;
  assign blk_done   = blk_done_q;
  assign blk_num    = blk_num_q;
  assign blk_slot   = blk_slot_q;
  assign wr_tick    = wr_tick_q;
  assign time_lost  = time_lost_q;
  assign band_lost  = band_lost_q;

endmodule

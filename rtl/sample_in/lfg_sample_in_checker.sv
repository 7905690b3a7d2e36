// Assertions on the sample input: FIFO heads, ring ports, the tag sequence and the width modes
module lfg_sample_in_checker
  import lfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FIFO heads
    input logic [NumBands-1:0] head_valid,
    input logic [NumBands-1:0] head_pop,

    // Writer
    input logic                            ring_we,
    input logic [RingAddrW-1:0]            ring_addr,
    input logic                            synced,
    input logic [ NumBands-1:0][TickW-1:0] hold_tag,
    input logic [    TickW-1:0]            expected,

    // Read ports
    input logic                 rd0_req,
    input logic                 rd0_band,
    input logic [RingAddrW-1:0] rd0_addr,
    input logic                 rd0_gnt,
    input logic                 rd0_rvalid,
    input logic                 rd1_req,
    input logic                 rd1_band,
    input logic [RingAddrW-1:0] rd1_addr,
    input logic                 rd1_gnt,
    input logic                 rd1_rvalid,

    // Status
    input logic                 time_valid,
    input logic                 word_done,
    input logic                 blk_done,
    input logic [   BlockW-1:0] blk_num,
    input logic [RingSlotW-1:0] blk_slot,
    input logic [    TickW-1:0] wr_tick,
    input logic                 time_lost,
    input logic [ NumBands-1:0] band_lost,

    // Width modes
    input logic [NumBands-1:0]             ring_two_bit,
    input logic [NumBands-1:0][ WordW-1:0] ring_wdata,
    input logic [NumBands-1:0]             width_take,
    input logic [NumBands-1:0][BlockW-1:0] width_stamp,
    input logic                            stamp_ok,
    input logic [  BlockW-1:0]             stamp_blk,

    // Register bus
    input logic reg_req,
    input logic reg_ack
);

  localparam logic [TickW-1:0] WordTicks = TickW'(SamplesPerWord);
  localparam logic [RingSlotW-1:0] LastSlot = RingSlotW'(RingBlocks - 1);
  localparam logic [WordInBlockW:0] LastWord = (WordInBlockW + 1)'(WordsPerBlock - 1);

  logic [WordInBlockW:0] words_in_block_q;
  logic                  slot_seen_q;
  logic [ RingSlotW-1:0] last_slot_q;
  logic [    BlockW-1:0] last_blk_q;
  logic [     TickW-1:0] written_tag_q;
  logic                  restarted_q;

  localparam logic [BlockW-1:0] SwitchBlocks = BlockW'(800);

  logic [NumBands-1:0]             block_width_valid_q;
  logic [NumBands-1:0]             block_width_q;
  logic [NumBands-1:0]             prev_two_bit_q;
  logic [NumBands-1:0]             switched_q;
  logic [NumBands-1:0][BlockW-1:0] switch_done_q;

  // Set after a whole reset cycle. The initial value is for simulation only.
  logic                            was_in_reset_q = 1'b0;

  always_ff @(posedge clk) was_in_reset_q <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1);

  // FIFO heads
  for (genvar band = 0; band < NumBands; band++) begin : g_band
    a_pop_valid :
    assert property (head_pop[band] |-> head_valid[band]);
  end

  // Ring ports
  a_write_addr :
  assert property (ring_we |-> ring_addr < RingAddrW'(RingWords));
  a_writer_first :
  assert property (ring_we |-> !rd0_gnt && !rd1_gnt);
  a_gnt0_req :
  assert property (rd0_gnt |-> rd0_req);
  a_gnt1_req :
  assert property (rd1_gnt |-> rd1_req);
  a_one_read_per_ring :
  assert property (rd0_gnt && rd1_gnt |-> rd0_band != rd1_band);
  a_rvalid0 :
  assert property (rd0_gnt |-> ##2 rd0_rvalid);
  a_rvalid1 :
  assert property (rd1_gnt |-> ##2 rd1_rvalid);
  a_rvalid0_gnt :
  assert property (rd0_rvalid |-> $past(rd0_gnt, 2));
  a_rvalid1_gnt :
  assert property (rd1_rvalid |-> $past(rd1_gnt, 2));
  a_req0_held :
  assert property (rd0_req && !rd0_gnt |=> rd0_req && $stable(rd0_band) && $stable(rd0_addr));
  a_req1_held :
  assert property (rd1_req && !rd1_gnt |=> rd1_req && $stable(rd1_band) && $stable(rd1_addr));
  a_req0_addr :
  assert property (rd0_req |-> rd0_addr < RingAddrW'(RingWords));
  a_req1_addr :
  assert property (rd1_req |-> rd1_addr < RingAddrW'(RingWords));

  // Tag sequence
  a_pair_tags :
  assert property (ring_we |-> hold_tag[0] == hold_tag[1]);
  a_in_sequence :
  assert property (ring_we && synced |-> hold_tag[0] == expected);
  a_restart_aligned :
  assert property (ring_we && !synced |-> hold_tag[0][SampleInBlockW-1:0] == '0);
  a_word_done :
  assert property (ring_we |=> word_done && time_valid);
  a_wr_tick :
  assert property (word_done |-> wr_tick == written_tag_q + WordTicks);
  a_lost_drops_time :
  assert property (time_lost |-> !time_valid && $past(time_valid));
  a_band_lost_is_time_lost :
  assert property (band_lost != '0 |-> time_lost);
  a_single_band :
  assert property (band_lost != '1);

  // Blocks
  a_blk_with_word :
  assert property (blk_done |-> word_done);
  a_blk_eighth_word :
  assert property (word_done |-> blk_done == (words_in_block_q == LastWord));
  a_blk_slot_next :
  assert property (blk_done && slot_seen_q
                   |-> blk_slot == ((last_slot_q == LastSlot) ? '0 : last_slot_q + 1'b1));
  a_blk_slot_range :
  assert property (blk_done |-> blk_slot <= LastSlot);
  a_blk_num :
  assert property (blk_done |-> blk_num == written_tag_q[TickW-1:SampleInBlockW]);
  a_blk_num_next :
  assert property (blk_done && slot_seen_q && !restarted_q |-> blk_num == last_blk_q + 1'b1);

  // The width blocks count from the number of the block being filled and
  // compare at its completion
  a_blk_fill_num :
  assert property (blk_done |-> blk_num == $past(hold_tag[0][TickW-1:SampleInBlockW]));
  a_blk_after_settle :
  assert property (blk_done |-> !$past(blk_done || time_lost));

  // Width modes
  for (genvar band = 0; band < NumBands; band++) begin : g_width
    a_width_at_block :
    assert property (ring_we && ring_addr[WordInBlockW-1:0] != '0 && block_width_valid_q[band]
                     |-> ring_two_bit[band] == block_width_q[band]);
    a_width_changes_at_block :
    assert property ($changed(
        ring_two_bit[band]
    ) |-> $past(
        blk_done || time_lost || width_take[band]
    ));
    a_one_bit_zeros :
    assert property (ring_we && !ring_two_bit[band] |-> ring_wdata[band][WordW-1:SignWordW] == '0);
    a_width_stamp :
    assert property (width_take[band] |=> width_stamp[band] == $past(stamp_blk));
    a_switch_spacing :
    assert property (ring_two_bit[band] != prev_two_bit_q[band] && switched_q[band] && $past(
        blk_done
    ) |-> last_blk_q - switch_done_q[band] >= SwitchBlocks);
  end

  a_take_needs_stamp :
  assert property (width_take != '0 |-> stamp_ok);
  a_stamp_rule :
  assert property (stamp_ok |-> stamp_blk == last_blk_q + BlockW'(2) && slot_seen_q && !time_lost);

  // Register bus
  a_ack_req :
  assert property (reg_ack |-> reg_req);
  a_ack_pulse :
  assert property (reg_ack |=> !reg_ack);

  // No transfer in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
                   !rst_n && was_in_reset_q |-> !rd0_gnt && !rd1_gnt && !reg_ack);

  // Width of each block at its first word, and the block of each switch
  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      block_width_valid_q <= '0;
      prev_two_bit_q      <= '0;
      switched_q          <= '0;
    end else begin
      for (int band = 0; band < NumBands; band++) begin
        if (time_lost) begin
          block_width_valid_q[band] <= 1'b0;
        end else if (ring_we && ring_addr[WordInBlockW-1:0] == '0) begin
          block_width_valid_q[band] <= 1'b1;
          block_width_q[band]       <= ring_two_bit[band];
        end
        prev_two_bit_q[band] <= ring_two_bit[band];
        // Switches at block completions, compared by block number while
        // no time is lost between them
        if (time_lost) begin
          switched_q[band] <= 1'b0;
        end else if (ring_two_bit[band] != prev_two_bit_q[band]) begin
          switched_q[band]    <= 1'b1;
          switch_done_q[band] <= last_blk_q;
        end
      end
    end
  end

  // Reference counters
  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      words_in_block_q <= '0;
      slot_seen_q      <= 1'b0;
      restarted_q      <= 1'b0;
    end else begin
      if (ring_we && !synced) begin
        restarted_q <= 1'b1;
      end else if (blk_done) begin
        restarted_q <= 1'b0;
      end
      if (ring_we && !synced) begin
        words_in_block_q <= '0;
      end else if (word_done) begin
        words_in_block_q <= blk_done ? '0 : words_in_block_q + 1'b1;
      end
      if (blk_done) begin
        slot_seen_q <= 1'b1;
        last_slot_q <= blk_slot;
        last_blk_q  <= blk_num;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ring_we) begin
      written_tag_q <= hold_tag[0];
    end
  end

  // Cover points
  logic [TickW-1:0] cover_tick_q;
  logic             cover_seen_q;

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1 || time_lost) begin
      cover_seen_q <= 1'b0;
    end else if (word_done) begin
      cover_tick_q <= wr_tick;
      cover_seen_q <= 1'b1;
    end
  end

  c_tick_wrap :
  cover property (word_done && cover_seen_q && cover_tick_q[TickW-1] && !wr_tick[TickW-1]);
  c_time_lost :
  cover property (time_lost);

endmodule

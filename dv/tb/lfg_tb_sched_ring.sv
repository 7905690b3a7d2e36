// Ring writer and ring read ports, behavioural, for the scheduler testbench
module lfg_tb_sched_ring
  import lfg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    lfg_ring_status_if.src status,
    lfg_ring_rd_if.ring rd0,
    lfg_ring_rd_if.ring rd1
);

  int unsigned word_period = 704;
  int unsigned grant_stall_pct = 20;
  bit running = 1'b0;

  // Block number of the first block after reset, so that a test can reach the upper stamp bits
  longint unsigned first_block = 0;

  initial begin
    void'($value$plusargs("first_block=%d", first_block));
  end

  longint unsigned words_written;
  longint unsigned blocks_done;
  int unsigned word_timer;
  int unsigned slot;
  int unsigned ring_word;
  logic [WordW-1:0] ring[NumBands][RingWords];
  logic ring_two_bit[NumBands][RingBlocks];

  logic stall_free0;
  logic stall_free1;
  logic [1:0] gnt_pipe0;
  logic [1:0] gnt_pipe1;
  logic [RingAddrW-1:0] addr_pipe0[2];
  logic [RingAddrW-1:0] addr_pipe1[2];
  logic band_pipe0[2];
  logic band_pipe1[2];

  // Width of each block: the bands switch every second block, out of step
  function automatic logic block_two_bit(input int band, input longint unsigned block);
    return 1'(block >> 1) ^ 1'(band);
  endfunction

  // Word contents name the band and the absolute word number, and a two-bit
  // block has its magnitude half set as well
  function automatic logic [WordW-1:0] pattern(input int band, input longint unsigned word);
    logic [SignWordW-1:0] signs;
    signs = {32'hc0de_0000 | 32'(band), 32'(word >> 32), 32'(word), 32'(word * 32'h9e37_79b9)};
    return {block_two_bit(band, word / WordsPerBlock) ? ~signs : '0, signs};
  endfunction

  task automatic time_lost_pulse(input logic [NumBands-1:0] bands);
    @(posedge clk);
    status.time_lost <= 1'b1;
    status.band_lost <= bands;
    @(posedge clk);
    status.time_lost <= 1'b0;
    status.band_lost <= '0;
  endtask

  // Band lost without time lost. The ring writer always pulses both together,
  // so only this bench can make band lost the first cause of a halt.
  task automatic band_lost_pulse(input logic [NumBands-1:0] bands);
    @(posedge clk);
    status.band_lost <= bands;
    @(posedge clk);
    status.band_lost <= '0;
  endtask

  always_ff @(posedge clk) begin
    status.word_done <= 1'b0;
    status.blk_done  <= 1'b0;
    if (!rst_n) begin
      status.time_valid <= 1'b0;
      status.blk_num    <= '0;
      status.blk_slot   <= '0;
      status.wr_tick    <= '0;
      status.time_lost  <= 1'b0;
      status.band_lost  <= '0;
      words_written     <= first_block * WordsPerBlock;
      blocks_done       <= first_block;
      word_timer        <= 0;
      slot              <= 0;
      ring_word         <= 0;
    end else if (running) begin
      status.time_valid <= 1'b1;
      if (word_timer + 1 >= word_period) begin
        word_timer <= 0;
        for (int band = 0; band < NumBands; band++) begin
          ring[band][ring_word] <= pattern(band, words_written);
          ring_two_bit[band][slot] <= block_two_bit(band, words_written / WordsPerBlock);
        end
        status.word_done <= 1'b1;
        status.wr_tick   <= TickW'((words_written + 1) * SamplesPerWord);
        words_written    <= words_written + 1;
        ring_word        <= (ring_word + 1 == RingWords) ? 0 : ring_word + 1;
        if ((words_written % WordsPerBlock) == WordsPerBlock - 1) begin
          status.blk_done <= 1'b1;
          status.blk_num  <= BlockW'(words_written / WordsPerBlock);
          status.blk_slot <= RingSlotW'(slot);
          blocks_done     <= blocks_done + 1;
          slot            <= (slot + 1 == RingBlocks) ? 0 : slot + 1;
        end
      end else begin
        word_timer <= word_timer + 1;
      end
    end
  end

  // Read ports: random stalls stand in for the writer and the other port
  always_comb begin
    rd0.gnt = rd0.req && stall_free0;
    rd1.gnt = rd1.req && stall_free1;
  end

  always_ff @(posedge clk) begin
    stall_free0 <= ($urandom_range(99) >= grant_stall_pct);
    stall_free1 <= ($urandom_range(99) >= grant_stall_pct);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gnt_pipe0 <= '0;
      gnt_pipe1 <= '0;
    end else begin
      gnt_pipe0 <= {gnt_pipe0[0], rd0.gnt};
      gnt_pipe1 <= {gnt_pipe1[0], rd1.gnt};
    end
    addr_pipe0[0] <= rd0.addr;
    addr_pipe0[1] <= addr_pipe0[0];
    band_pipe0[0] <= rd0.band;
    band_pipe0[1] <= band_pipe0[0];
    addr_pipe1[0] <= rd1.addr;
    addr_pipe1[1] <= addr_pipe1[0];
    band_pipe1[0] <= rd1.band;
    band_pipe1[1] <= band_pipe1[0];
  end

  always_comb begin
    rd0.rvalid  = gnt_pipe0[1];
    rd1.rvalid  = gnt_pipe1[1];
    rd0.rdata   = ring[band_pipe0[1]][addr_pipe0[1]];
    rd1.rdata   = ring[band_pipe1[1]][addr_pipe1[1]];
    rd0.two_bit = ring_two_bit[band_pipe0[1]][addr_pipe0[1]/WordsPerBlock];
    rd1.two_bit = ring_two_bit[band_pipe1[1]][addr_pipe1[1]/WordsPerBlock];
  end

endmodule

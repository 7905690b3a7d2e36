// One-burst-ahead prefetch for one engine
//
// For an issued channel we derive the block and ring slot from the lag, read
// the context, ask the window generator for the window and read the block's
// eight ring words, with these steps overlapped. The finished descriptor is
// held until the engine accepts it, and only then is a new issue taken.
module lfg_chan_sched_prefetch
  import lfg_pkg::*;
  import lfg_chan_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Issue
    input  logic                 issue,
    input  logic [    ChanW-1:0] issue_chan,
    input  logic [     LagW-1:0] issue_lag,
    input  logic [   BlockW-1:0] blk_last,
    input  logic [RingSlotW-1:0] slot_last,
    input  logic                 issue_bank,
    input  logic                 issue_band,
    input  logic                 issue_boc,
    input  logic [ SpacingW-1:0] issue_spacing,
    output logic                 idle,

    // Armed commit of the issued channel, target from the switch table one
    // cycle after the issue
    input logic                        issue_sw,
    input logic                        issue_sw_bank,
    input rate_change_e                issue_sw_rate,
    input logic                        issue_sw_boc,
    input logic         [SpacingW-1:0] issue_sw_spacing,
    input logic         [ PeriodW-1:0] sw_period,
    input logic         [ SecIdxW-1:0] sw_sec,

    // Context read
    output logic                    ctx_req,
    output logic        [ChanW-1:0] ctx_chan,
    input  logic                    ctx_gnt,
    input  logic                    ctx_valid,
    input  eng_state_t              ctx_state,
    input  loop_words_t             ctx_words,

    // Window generator
    output logic         chip_req_valid,
    output chip_req_t    chip_req,
    input  logic         chip_req_ready,
    input  logic         chip_rsp_valid,
    input  chip_window_t chip_rsp,

    // Ring
    output logic                 ring_req,
    output logic                 ring_band,
    output logic [RingAddrW-1:0] ring_addr,
    input  logic                 ring_gnt,
    input  logic                 ring_rvalid,
    input  logic [    WordW-1:0] ring_rdata,
    input  logic                 ring_two_bit,

    // Epoch table
    input epoch_entry_t [OpenEpochs-1:0] epochs,

    // Engine
    output logic           desc_valid,
    output burst_desc_t    desc,
    output burst_samples_t samples,
    input  logic           desc_ready
);

  localparam int unsigned WordCountW = WordInBlockW + 1;
  localparam int unsigned FracShift = SampleInBlockW;
  localparam int unsigned FwLowW = FreqW - FracShift;
  localparam logic [RingSlotW-1:0] RingBlocksSlot = RingSlotW'(RingBlocks);
  localparam logic [WordCountW-1:0] WordsAll = WordCountW'(WordsPerBlock);
  localparam int unsigned HalfW = FreqW / 2;
  localparam int unsigned ConvStages = 4;
  localparam logic [HalfW-1:0] DownHigh = 16'h1999;
  localparam logic [HalfW-1:0] DownLow = 16'h999a;

  // Captured at issue
  logic                                busy_q;
  logic           [         ChanW-1:0] chan_q;
  logic                                bank_q;
  logic                                band_q;
  logic                                boc_q;
  logic           [      SpacingW-1:0] spacing_q;
  logic           [          LagW-1:0] behind_q;
  logic           [        BlockW-1:0] blk_last_q;
  logic           [     RingSlotW-1:0] slot_last_q;

  // Block and slot
  logic                                geom1_q;
  logic                                geom2_q;
  logic                                geom_done_q;
  logic           [  SampleInBlockW:0] blk_low_q;
  logic           [       RingSlotW:0] slot_diff_q;
  logic           [        BlockW-1:0] block_q;
  logic           [     RingSlotW-1:0] slot_q;

  // Context and advance
  logic                                ctx_req_q;
  logic                                ctx_done_q;
  eng_state_t                          state_q;
  loop_words_t                         words_q;
  logic                                adv1_q;
  logic                                adv2_q;
  logic                                adv_done_q;
  logic                                adv_carry_q;
  logic           [       WinOffW-1:0] advance_q;
  logic           [       CodeFracW:0] frac_sum;
  logic           [       WinOffW-1:0] advance_sum;

  // Window
  logic                                chip_pend_q;
  logic                                chip_wait_q;
  logic                                chip_done_q;
  chip_window_t                        window_q;

  // Ring words
  logic           [    WordCountW-1:0] word_sent_q;
  logic           [    WordCountW-1:0] word_recv_q;
  burst_samples_t                      samples_q;
  logic                                two_bit_q;

  // Latch
  logic                                latch_done_q;
  logic                                latch_q;
  logic           [SampleInBlockW-1:0] latch_off_q;
  logic           [    OpenEpochs-1:0] epoch_match;
  logic           [SampleInBlockW-1:0] match_off;

  logic                                handover;

  // Bank switch. While a commit of the channel is armed, the window request
  // and the descriptor carry the switch, and at a chip-rate change the
  // converted code word.
  logic                                sw_q;
  logic                                sw_bank_q;
  rate_change_e                        sw_rate_q;
  logic                                sw_boc_q;
  logic           [      SpacingW-1:0] sw_spacing_q;
  logic           [       PeriodW-1:0] sw_period_q;
  logic           [       SecIdxW-1:0] sw_sec_q;
  bank_switch_t                        sw_field;
  logic           [         FreqW-1:0] sw_code_fw;

  // Code word conversion for a chip-rate change, up min(10 w, max) and down
  // (w * 0x1999_999A) >> 32 from four 16x16 products
  logic           [    ConvStages-1:0] conv_pipe_q;
  logic           [       2*HalfW-1:0] prod_hh_q;
  logic           [       2*HalfW-1:0] prod_hl_q;
  logic           [       2*HalfW-1:0] prod_lh_q;
  logic           [       2*HalfW-1:0] prod_ll_q;
  logic           [         2*HalfW:0] mid_q;
  logic           [       2*HalfW-1:0] hh_d_q;
  logic           [       2*HalfW-1:0] ll_d_q;
  logic           [         2*HalfW:0] low_sum_q;
  logic           [       2*HalfW-1:0] hh_dd_q;
  logic           [           HalfW:0] mid_d_q;
  logic           [         FreqW+3:0] ten_q;
  logic           [         FreqW-1:0] up_q;
  logic           [         FreqW-1:0] up_d_q;
  logic           [         FreqW-1:0] conv_q;

  assign handover = desc_valid && desc_ready;

  // Issue capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (issue) begin
      busy_q <= 1'b1;
    end else if (handover) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      chan_q       <= issue_chan;
      bank_q       <= issue_bank;
      band_q       <= issue_band;
      boc_q        <= issue_boc;
      spacing_q    <= issue_spacing;
      sw_q         <= issue_sw;
      sw_bank_q    <= issue_sw_bank;
      sw_rate_q    <= issue_sw ? issue_sw_rate : RATE_SAME;
      sw_boc_q     <= issue_sw_boc;
      sw_spacing_q <= issue_sw_spacing;
      behind_q     <= issue_lag - 1'b1;
      blk_last_q   <= blk_last;
      slot_last_q  <= slot_last;
    end
  end

  // Block and ring slot, block = last completed - (lag - 1), split in two steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geom1_q     <= 1'b0;
      geom2_q     <= 1'b0;
      geom_done_q <= 1'b0;
    end else begin
      geom1_q <= issue;
      geom2_q <= geom1_q;
      if (issue || handover) begin
        geom_done_q <= 1'b0;
      end else if (geom2_q) begin
        geom_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (geom1_q) begin
      sw_period_q <= sw_period;
      sw_sec_q    <= sw_sec;
      blk_low_q   <= {1'b0, blk_last_q[SampleInBlockW-1:0]} - (SampleInBlockW + 1)'(behind_q);
      slot_diff_q <= {1'b0, slot_last_q} - (RingSlotW + 1)'(behind_q);
    end
    if (geom2_q) begin
      block_q <= {
        blk_last_q[BlockW-1:SampleInBlockW] - (BlockW - SampleInBlockW)'(blk_low_q[SampleInBlockW]),
        blk_low_q[SampleInBlockW-1:0]
      };
      slot_q <= slot_diff_q[RingSlotW] ? slot_diff_q[RingSlotW-1:0] + RingBlocksSlot :
          slot_diff_q[RingSlotW-1:0];
    end
  end

  // Context read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_req_q  <= 1'b0;
      ctx_done_q <= 1'b0;
    end else begin
      if (issue) begin
        ctx_req_q <= 1'b1;
      end else if (ctx_gnt) begin
        ctx_req_q <= 1'b0;
      end
      if (issue || handover) begin
        ctx_done_q <= 1'b0;
      end else if (ctx_valid) begin
        ctx_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_valid) begin
      state_q <= ctx_state;
      words_q <= ctx_words;
      // Ten times the code word is formed as the word arrives, away from the
      // word register's fan-out. One context read is made per issue.
      ten_q   <= {ctx_words.code_fw, 3'b000} + {2'b00, ctx_words.code_fw, 1'b0};
    end
  end

  // Chip advance = (code_frac + 512 * code_fw) >> 32, low add first
  assign frac_sum = {1'b0, state_q.code_frac} + {1'b0, words_q.code_fw[FwLowW-1:0], FracShift'(0)};
  assign advance_sum = WinOffW'(words_q.code_fw[FreqW-1:FwLowW]) + WinOffW'(adv_carry_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adv1_q     <= 1'b0;
      adv2_q     <= 1'b0;
      adv_done_q <= 1'b0;
    end else begin
      adv1_q <= ctx_valid;
      adv2_q <= adv1_q;
      if (issue || handover) begin
        adv_done_q <= 1'b0;
      end else if (adv2_q) begin
        adv_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv1_q) begin
      adv_carry_q <= frac_sum[CodeFracW];
    end
    if (adv2_q) begin
      advance_q <= advance_sum;
    end
  end

  // Code word conversion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conv_pipe_q <= '0;
    end else begin
      conv_pipe_q <= {conv_pipe_q[ConvStages-2:0], adv1_q};
    end
  end

  always_ff @(posedge clk) begin
    if (adv1_q) begin
      prod_hh_q <= words_q.code_fw[FreqW-1:HalfW] * DownHigh;
      prod_hl_q <= words_q.code_fw[FreqW-1:HalfW] * DownLow;
      prod_lh_q <= words_q.code_fw[HalfW-1:0] * DownHigh;
      prod_ll_q <= words_q.code_fw[HalfW-1:0] * DownLow;
    end
    if (conv_pipe_q[0]) begin
      mid_q  <= {1'b0, prod_hl_q} + {1'b0, prod_lh_q};
      hh_d_q <= prod_hh_q;
      ll_d_q <= prod_ll_q;
      up_q   <= (ten_q > (FreqW + 4)'(CodeWordMax)) ? CodeWordMax : ten_q[FreqW-1:0];
    end
    if (conv_pipe_q[1]) begin
      low_sum_q <= {1'b0, ll_d_q} + {1'b0, mid_q[HalfW-1:0], HalfW'(0)};
      hh_dd_q   <= hh_d_q;
      mid_d_q   <= mid_q[2*HalfW:HalfW];
      up_d_q    <= up_q;
    end
    if (conv_pipe_q[2]) begin
      if (sw_rate_q == RATE_UP) begin
        conv_q <= up_d_q;
      end else begin
        conv_q <= hh_dd_q + FreqW'(mid_d_q) + FreqW'(low_sum_q[2*HalfW]);
      end
    end
  end

  assign sw_code_fw = !sw_q ? '0 : ((sw_rate_q == RATE_SAME) ? words_q.code_fw : conv_q);

  always_comb begin
    sw_field = '0;
    if (sw_q) begin
      sw_field.valid  = 1'b1;
      sw_field.bank   = sw_bank_q;
      sw_field.period = sw_period_q;
      sw_field.sec    = sw_sec_q;
    end
  end

  // Window request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chip_pend_q <= 1'b0;
      chip_wait_q <= 1'b0;
      chip_done_q <= 1'b0;
    end else begin
      if (conv_pipe_q[ConvStages-1]) begin
        chip_pend_q <= 1'b1;
      end else if (chip_req_ready) begin
        chip_pend_q <= 1'b0;
      end
      if (chip_pend_q && chip_req_ready) begin
        chip_wait_q <= 1'b1;
      end else if (chip_rsp_valid) begin
        chip_wait_q <= 1'b0;
      end
      if (issue || handover) begin
        chip_done_q <= 1'b0;
      end else if (chip_wait_q && chip_rsp_valid) begin
        chip_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chip_wait_q && chip_rsp_valid) begin
      window_q <= chip_rsp;
    end
  end

  assign chip_req_valid = chip_pend_q;
  always_comb begin
    chip_req            = '0;
    chip_req.chan       = chan_q;
    chip_req.bank       = bank_q;
    chip_req.base       = state_q.code;
    chip_req.advance    = advance_q;
    chip_req.sw         = sw_field;
    chip_req.sw_rate    = sw_rate_q;
    chip_req.code_frac  = state_q.code_frac;
    chip_req.code_fw    = words_q.code_fw;
    chip_req.sw_code_fw = sw_code_fw;
  end

  // Ring words, requests on grants and data in order two cycles later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_sent_q <= '0;
      word_recv_q <= '0;
    end else if (issue) begin
      word_sent_q <= '0;
      word_recv_q <= '0;
    end else begin
      if (ring_req && ring_gnt) begin
        word_sent_q <= word_sent_q + 1'b1;
      end
      if (ring_rvalid) begin
        word_recv_q <= word_recv_q + 1'b1;
      end
    end
  end

  // Every word of a block carries its slot's width, so the first one sets it
  always_ff @(posedge clk) begin
    if (ring_rvalid) begin
      samples_q[word_recv_q[WordInBlockW-1:0]] <= ring_rdata;
    end
    if (ring_rvalid && (word_recv_q == '0)) begin
      two_bit_q <= ring_two_bit;
    end
  end

  assign ring_req  = busy_q && geom_done_q && (word_sent_q != WordsAll);
  assign ring_band = band_q;
  assign ring_addr = {slot_q, word_sent_q[WordInBlockW-1:0]};

  // Latch placement from the open epochs, once the block and the next epoch
  // are known
  always_comb begin
    match_off = '0;
    for (int entry = OpenEpochs - 1; entry >= 0; entry--) begin
      epoch_match[entry] = epochs[entry].valid && (epochs[entry].index == state_q.next_epoch) &&
          (epochs[entry].tick[TickW-1:SampleInBlockW] == block_q);
      if (epoch_match[entry]) begin
        match_off = epochs[entry].tick[SampleInBlockW-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_done_q <= 1'b0;
    end else if (issue || handover) begin
      latch_done_q <= 1'b0;
    end else if (busy_q && geom_done_q && ctx_done_q) begin
      latch_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (busy_q && geom_done_q && ctx_done_q && !latch_done_q) begin
      latch_q     <= |epoch_match;
      latch_off_q <= match_off;
    end
  end

  // Descriptor
  assign desc_valid = busy_q && ctx_done_q && adv_done_q && chip_done_q && latch_done_q &&
      (word_recv_q == WordsAll);

  always_comb begin
    desc            = '0;
    desc.chan       = chan_q;
    desc.bank       = bank_q;
    desc.block      = block_q;
    desc.st         = state_q;
    desc.words      = words_q;
    desc.spacing    = spacing_q;
    desc.boc        = boc_q;
    desc.latch      = latch_q;
    desc.latch_off  = latch_off_q;
    desc.window     = window_q;
    desc.sw         = sw_field;
    desc.sw_rate    = sw_rate_q;
    desc.sw_code_fw = sw_code_fw;
    desc.two_bit    = two_bit_q;
    if (sw_q) begin
      desc.sw_spacing = sw_spacing_q;
      desc.sw_boc     = sw_boc_q;
    end
  end

  assign samples  = samples_q;
  assign idle     = !busy_q;
  assign ctx_req  = ctx_req_q;
  assign ctx_chan = chan_q;

endmodule

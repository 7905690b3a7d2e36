// Assertions on the code generator's ports and its two shared RAM ports
module lfg_code_gen_checker
  import lfg_pkg::*;
  import lfg_code_gen_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        chip0_req_valid,
    input logic                        chip0_req_ready,
    input chip_req_t                   chip0_req,
    input logic                        chip0_rsp_valid,
    input chip_window_t                chip0_rsp,
    input logic                        chip1_req_valid,
    input logic                        chip1_req_ready,
    input chip_req_t                   chip1_req,
    input logic                        chip1_rsp_valid,
    input chip_window_t                chip1_rsp,
    input logic                        seek_req_valid,
    input logic                        seek_req_ready,
    input logic                        seek_rsp_valid,
    input logic                        reg_req,
    input logic                        reg_ack,
    input logic                        query_req,
    input logic                        query_ack,
    input logic         [         6:0] cfg_req,
    input logic         [         6:0] cfg_gnt,
    input logic                        cfg_wr_en,
    input logic         [CfgAddrW-1:0] cfg_wr_addr,
    input logic         [         3:0] code_req,
    input logic         [         3:0] code_gnt,
    input logic                        code_ram_ready,

    // Acquisition fill port
    input logic                        fill_req_valid,
    input logic                        fill_req_ready,
    input logic      [      ChanW-1:0] fill_chan,
    input logic                        fill_active,
    input logic                        fill_data_valid,
    input logic      [            7:0] fill_data,
    input logic                        fill_data_last,
    input logic      [      ChipW-1:0] fill_length,
    input logic                        fill_err,
    input logic      [NumChannels-1:0] bank_active,
    input logic      [   CfgAddrW-1:0] fill_cfg_addr,
    input code_cfg_t                   cfg_rd_data,

    // Fill path's own window generator
    input logic         fill_window_req_valid,
    input logic         fill_window_req_ready,
    input chip_req_t    fill_window_req,
    input logic         fill_window_rsp_valid,
    input chip_window_t fill_window_rsp,

    // Cover points only: the secondary bit flips at the window's wrap
    input logic [1:0] sec_flip
);

  localparam int unsigned ResponseLimit = 32;
  localparam int unsigned SwitchLimit = 48;
  localparam int unsigned RateLimit = 80;
  localparam int unsigned QueryLimit = 64;
  localparam int unsigned AckLimit = 64;
  localparam int unsigned SeekLimit = 2400;
  localparam int unsigned CountW = 32;
  localparam int unsigned FillChips = 8;
  localparam int unsigned FillStride = WindowChips - GroupChips;
  localparam int unsigned FillGapLimit = 64;
  localparam int unsigned CfgFill = 4;

  logic      [CountW-1:0] accepted0_q;
  logic      [CountW-1:0] answered0_q;
  logic      [CountW-1:0] accepted1_q;
  logic      [CountW-1:0] answered1_q;
  logic      [CountW-1:0] seek_age_q;
  logic                   seek_open_q;
  logic      [CountW-1:0] reg_age_q;
  logic      [CountW-1:0] query_age_q;

  // Open window request of each port, its age and its limit
  chip_req_t              open0_q;
  chip_req_t              open1_q;
  logic      [CountW-1:0] age0_q;
  logic      [CountW-1:0] age1_q;
  logic      [CountW-1:0] limit0_q;
  logic      [CountW-1:0] limit1_q;

  function automatic logic may_switch(input chip_req_t req);
    return req.sw.valid && (req.base.period + 1'b1 == req.sw.period);
  endfunction

  function automatic logic [CountW-1:0] response_limit(input chip_req_t req);
    if (!may_switch(req)) begin
      return CountW'(ResponseLimit);
    end
    return (req.sw_rate == RATE_SAME) ? CountW'(SwitchLimit) : CountW'(RateLimit);
  endfunction

  // What a response may hold for its request
  function automatic logic window_fits(input chip_req_t req, input chip_window_t rsp);
    logic fits;
    fits = !rsp.switched || (may_switch(req) && rsp.wrap && (rsp.wrap_off != '0));
    fits &= rsp.switched || (rsp.sw_sample == (SampleInBlockW + 1)'(SamplesPerBlock));
    fits &= (rsp.switched && (req.sw_rate != RATE_SAME)) || (rsp.advance == req.advance);
    fits &= !rsp.switched || (rsp.advance < rsp.wrap_off) ||
        ((rsp.next.period == req.sw.period) && (rsp.next.sec == req.sw.sec) &&
         (rsp.next.chip == ChipW'(rsp.advance - rsp.wrap_off)));
    return fits;
  endfunction

  // Request and response counts
  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      accepted0_q <= '0;
      answered0_q <= '0;
      accepted1_q <= '0;
      answered1_q <= '0;
      seek_open_q <= 1'b0;
      seek_age_q  <= '0;
      reg_age_q   <= '0;
      query_age_q <= '0;
    end else begin
      accepted0_q <= accepted0_q + CountW'(chip0_req_valid && chip0_req_ready);
      answered0_q <= answered0_q + CountW'(chip0_rsp_valid);
      accepted1_q <= accepted1_q + CountW'(chip1_req_valid && chip1_req_ready);
      answered1_q <= answered1_q + CountW'(chip1_rsp_valid);
      if (seek_req_valid && seek_req_ready) begin
        seek_open_q <= 1'b1;
        seek_age_q  <= '0;
      end else if (seek_rsp_valid) begin
        seek_open_q <= 1'b0;
      end else if (seek_open_q) begin
        seek_age_q <= seek_age_q + 1'b1;
      end
      reg_age_q   <= (reg_req && !reg_ack) ? reg_age_q + 1'b1 : '0;
      query_age_q <= (query_req && !query_ack) ? query_age_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (chip0_req_valid && chip0_req_ready) begin
      open0_q  <= chip0_req;
      limit0_q <= response_limit(chip0_req);
      age0_q   <= '0;
    end else begin
      age0_q <= age0_q + 1'b1;
    end
    if (chip1_req_valid && chip1_req_ready) begin
      open1_q  <= chip1_req;
      limit1_q <= response_limit(chip1_req);
      age1_q   <= '0;
    end else begin
      age1_q <= age1_q + 1'b1;
    end
  end

  // Engine ports. A window that may switch bank has a longer bound.
  a_chip0_response_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (accepted0_q != answered0_q) |-> (age0_q < limit0_q));
  a_chip1_response_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (accepted1_q != answered1_q) |-> (age1_q < limit1_q));
  a_chip0_switch_fields :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) chip0_rsp_valid |-> window_fits(
      open0_q, chip0_rsp
  ));
  a_chip1_switch_fields :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) chip1_rsp_valid |-> window_fits(
      open1_q, chip1_rsp
  ));
  a_chip0_one_response :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip0_rsp_valid |-> (accepted0_q != answered0_q));
  a_chip1_one_response :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip1_rsp_valid |-> (accepted1_q != answered1_q));
  a_chip0_one_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (accepted0_q - answered0_q) <= 1);
  a_chip1_one_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (accepted1_q - answered1_q) <= 1);
  a_chip0_advance :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip0_req_valid && chip0_req_ready |-> (chip0_req.advance < WinOffW'(WindowChips)) &&
      (chip0_req.chan < ChanW'(NumChannels)));
  a_chip1_advance :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip1_req_valid && chip1_req_ready |-> (chip1_req.advance < WinOffW'(WindowChips)) &&
      (chip1_req.chan < ChanW'(NumChannels)));
  a_chip0_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip0_req_valid && !chip0_req_ready |=> chip0_req_valid && $stable(
      chip0_req
  ));
  a_chip1_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      chip1_req_valid && !chip1_req_ready |=> chip1_req_valid && $stable(
      chip1_req
  ));
  a_ready_in_reset :
  assert property (@(posedge clk) $past(
      !rst_n
  ) && !rst_n |-> !chip0_req_ready && !chip1_req_ready && !seek_req_ready && !reg_ack);

  // Seek and register bus
  a_seek_response :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) seek_rsp_valid |-> seek_open_q);
  a_seek_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) seek_age_q < SeekLimit);
  a_reg_ack_with_req :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) reg_ack |-> reg_req);
  a_reg_ack_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) reg_ack |=> !reg_ack);
  a_reg_ack_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) reg_age_q < AckLimit);

  // Code length query
  a_query_ack_with_req :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) query_ack |-> query_req);
  a_query_ack_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) query_ack |=> !query_ack);
  a_query_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) query_age_q < QueryLimit);

  // Shared RAM ports
  a_cfg_one_reader :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(cfg_gnt));
  a_cfg_grant_asked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (cfg_gnt & ~cfg_req) == '0);
  a_cfg_grant_given :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (cfg_req != '0) |-> (cfg_gnt != '0));
  a_cfg_write_in_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      cfg_wr_en |-> ((CfgAddrW + 1)'(cfg_wr_addr) < (CfgAddrW + 1)'(CfgEntries)));
  a_code_one_user :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(code_gnt));
  a_code_grant_asked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (code_gnt & ~code_req) == '0);
  a_code_grant_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (code_gnt != '0) |-> code_ram_ready);

  // Acquisition fill: one fill at a time, beats only inside a taken fill, the
  // beat count and the zero tail from the length on the last beat
  logic                     fill_open_q;
  logic                     fill_refuse_q;
  logic        [ ChanW-1:0] fill_chan_q;
  logic        [CountW-1:0] fill_beats_q;
  logic        [CountW-1:0] fill_gap_q;
  logic                     fill_accept;
  logic                     fill_end;
  logic                     fill_window_open_q;
  logic                     fill_window_chained_q;
  logic        [CountW-1:0] fill_window_age_q;
  code_state_t              fill_window_next_q;
  logic                     fill_window_accept;
  logic                     reset_seen_q;
  logic                     fill_bank_q;
  logic                     fill_cfg_read_q;
  code_cfg_t                fill_cfg_q;

  assign fill_accept = fill_req_valid && fill_req_ready;
  assign fill_end = fill_data_valid && fill_data_last;
  assign fill_window_accept = fill_window_req_valid && fill_window_req_ready;

  function automatic logic [CountW-1:0] fill_beats(input logic [ChipW-1:0] length);
    return (CountW'(length) + CountW'(FillChips - 1)) >> $clog2(FillChips);
  endfunction

  function automatic logic [FillChips-1:0] fill_tail_mask(input logic [ChipW-1:0] length,
                                                          input logic [CountW-1:0] beat);
    logic [CountW-1:0] left;
    left = CountW'(length) - beat * CountW'(FillChips);
    for (int position = 0; position < FillChips; position++) begin
      fill_tail_mask[position] = CountW'(position) < left;
    end
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      fill_open_q           <= 1'b0;
      fill_beats_q          <= '0;
      fill_gap_q            <= '0;
      fill_window_open_q    <= 1'b0;
      fill_window_chained_q <= 1'b0;
      fill_window_age_q     <= '0;
    end else begin
      fill_gap_q <= fill_gap_q + 1'b1;
      if (fill_accept) begin
        fill_open_q           <= 1'b1;
        fill_beats_q          <= '0;
        fill_gap_q            <= '0;
        fill_window_chained_q <= 1'b0;
      end else if (fill_data_valid) begin
        fill_beats_q <= fill_beats_q + 1'b1;
        fill_gap_q   <= '0;
        if (fill_data_last) begin
          fill_open_q <= 1'b0;
        end
      end
      if (fill_window_accept) begin
        fill_window_open_q <= 1'b1;
        fill_window_age_q  <= '0;
      end else if (fill_window_rsp_valid) begin
        fill_window_open_q    <= 1'b0;
        fill_window_chained_q <= 1'b1;
      end else begin
        fill_window_age_q <= fill_window_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    reset_seen_q    <= (rst_n === 1'b0);
    fill_cfg_read_q <= cfg_gnt[CfgFill];
    if (fill_accept) begin
      fill_chan_q <= fill_chan;
      fill_refuse_q <= (fill_chan >= ChanW'(NumChannels));
      fill_bank_q   <= (fill_chan < ChanW'(NumChannels)) &&
          (bank_active[fill_chan[ChanIdxW-1:0]] == fill_active);
    end
    if (fill_cfg_read_q) begin
      fill_cfg_q <= cfg_rd_data;
    end
    if (fill_window_rsp_valid) begin
      fill_window_next_q <= fill_window_rsp.next;
    end
  end

  // Fill request
  a_fill_req_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_req_valid && !fill_req_ready |=> fill_req_valid && $stable(
      {fill_chan, fill_active}
  ));
  a_fill_ready_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_req_ready |-> !fill_open_q && !fill_data_valid);
  a_fill_one_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_accept |-> !fill_open_q);

  // Fill beats
  a_fill_beat_taken :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_data_valid |-> fill_open_q);
  a_fill_refused_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_data_valid && fill_refuse_q |-> fill_err && fill_data_last && (fill_beats_q == '0));
  a_fill_err_refused :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_data_valid && fill_err |-> fill_refuse_q);
  a_fill_beat_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_end && !fill_err |-> (fill_length != '0) &&
      (fill_beats_q + 1'b1 == fill_beats(
      fill_length
  )));
  a_fill_tail_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_end && !fill_err |-> (fill_data & ~fill_tail_mask(
      fill_length, fill_beats_q
  )) == '0);
  a_fill_bank_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      cfg_gnt[CfgFill] |-> fill_open_q && !fill_refuse_q &&
      (fill_cfg_addr == {fill_chan_q[ChanIdxW-1:0], fill_bank_q}));
  a_fill_length :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_end && !fill_err |-> fill_length == fill_cfg_q.code_len);
  a_fill_progress :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_open_q |-> fill_gap_q < FillGapLimit);

  // Fill window requests: held until taken, one open, chained from chip 0 of
  // period 0 by the previous response's next state, 152 chips a step. Chip 0
  // holds the seeds, or zero registers for a memory code as a seek answers.
  a_fill_window_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_window_req_valid && !fill_window_req_ready |=> fill_window_req_valid && $stable(
      fill_window_req
  ));
  a_fill_window_in_fill :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_window_req_valid |-> fill_open_q && !fill_refuse_q);
  a_fill_window_one_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_window_accept |-> !fill_window_open_q);
  a_fill_window_response :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_window_rsp_valid |-> fill_window_open_q);
  a_fill_window_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_window_open_q |-> fill_window_age_q < ResponseLimit);
  a_fill_window_step :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_window_accept |-> (fill_window_req.advance == WinOffW'(FillStride)) &&
      !fill_window_req.sw.valid && (fill_window_req.chan == fill_chan_q));
  a_fill_window_first :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_window_accept && !fill_window_chained_q |-> (fill_window_req.base.period == '0) &&
      (fill_window_req.base.chip == '0) && (fill_window_req.base.count_a == '0) &&
      (fill_window_req.base.count_b == '0) &&
      (fill_window_req.base.lfsr_a == (fill_cfg_q.memory ? '0 : fill_cfg_q.lfsr_a.seed)) &&
      (fill_window_req.base.lfsr_b == (fill_cfg_q.memory ? '0 : fill_cfg_q.lfsr_b.seed)));
  a_fill_window_chain :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_window_accept && fill_window_chained_q |-> fill_window_req.base == fill_window_next_q);

  // Fill across reset. No request is taken from the first reset cycle on. The
  // beat registers clear at the first reset edge, so a beat may still show in
  // that cycle, where the acquisition unit shares the reset and drops it.
  a_fill_ready_in_reset :
  assert property (@(posedge clk) (rst_n === 1'b0) |-> !fill_req_ready);
  a_fill_quiet_in_reset :
  assert property (@(posedge clk) reset_seen_q && (rst_n === 1'b0) |-> !fill_data_valid);
  a_fill_ready_after_reset :
  assert property (@(posedge clk) (rst_n === 1'b1) && $past(
      rst_n === 1'b1
  ) && $past(
      rst_n === 1'b0, 2
  ) |-> fill_req_ready);

  c_fill_done :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_end && !fill_err);
  c_fill_short_tail :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill_end && !fill_err && (fill_length[2:0] != '0));
  c_fill_refused :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_end && fill_err);
  c_fill_during_seek :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_data_valid && seek_open_q);
  c_fill_reset_open :
  cover property (@(posedge clk) (rst_n === 1'b0) && fill_open_q);
  c_fill_after_reset :
  cover property (@(posedge clk) (rst_n === 1'b1) && $past(
      rst_n === 1'b1
  ) && $past(
      rst_n === 1'b0, 2
  ) && fill_accept);

  // Cover points. The wrap sample is where the prompt, WindowLead chips past
  // the base, first reaches the wrap offset, as the engine places its dump.
  function automatic logic [SampleInBlockW:0] wrap_sample(input chip_req_t request,
                                                          input chip_window_t window);
    logic [63:0] position;
    logic [63:0] previous;
    wrap_sample = (SampleInBlockW + 1)'(SamplesPerBlock);
    for (int n = SamplesPerBlock - 1; n >= 0; n--) begin
      position = (64'(WindowLead) << 32) + 64'(request.code_frac) + 64'(n) * 64'(request.code_fw);
      previous = position - 64'(request.code_fw);
      if (((previous >> 32) < 64'(window.wrap_off)) && ((position >> 32) >= 64'(window.wrap_off))) begin
        wrap_sample = (SampleInBlockW + 1)'(n);
      end
    end
  endfunction

  chip_req_t [1:0] cover_req_q;
  logic      [1:0] flip_mid_group;

  always_ff @(posedge clk) begin
    if (chip0_req_valid && chip0_req_ready) cover_req_q[0] <= chip0_req;
    if (chip1_req_valid && chip1_req_ready) cover_req_q[1] <= chip1_req;
  end

  // A wrap off the first lane of its eight-sample group
  always @(posedge clk) begin
    logic [SampleInBlockW:0] sample;
    flip_mid_group <= '0;
    if (chip0_rsp_valid && chip0_rsp.wrap && sec_flip[0] && !cover_req_q[0].sw.valid) begin
      sample = wrap_sample(cover_req_q[0], chip0_rsp);
      flip_mid_group[0] <= (sample[2:0] != '0) && !sample[SampleInBlockW];
    end
    if (chip1_rsp_valid && chip1_rsp.wrap && sec_flip[1] && !cover_req_q[1].sw.valid) begin
      sample = wrap_sample(cover_req_q[1], chip1_rsp);
      flip_mid_group[1] <= (sample[2:0] != '0) && !sample[SampleInBlockW];
    end
  end

  c_wrap_sec_flip :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (chip0_rsp_valid && chip0_rsp.wrap && sec_flip[0]) ||
      (chip1_rsp_valid && chip1_rsp.wrap && sec_flip[1]));
  c_period_end_sec_flip_in_group :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) flip_mid_group != '0);

endmodule

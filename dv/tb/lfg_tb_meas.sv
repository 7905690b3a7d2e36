// Measurement unit testbench with behavioural ring writer, scheduler, loop, seek and DMA
//
// Every expected value comes from the models here: epoch ticks from a
// separate 80-bit fixed-point grid, start propagation from 128-bit
// arithmetic, and epoch contents from the latches the scheduler model sent.
// The scenario is picked with +TEST=<name>.
`timescale 1ns / 1ps
module lfg_tb_meas;
  import lfg_pkg::*;

  localparam int unsigned FirstTick = 100_000;
  localparam int unsigned GridPage = 32'h400;
  localparam int unsigned SlotPage = 32'h800;
  localparam int unsigned Period1k = 40_920;
  localparam int unsigned TicksPerMs = 40_920;
  localparam int unsigned AdvanceBits = 40;

  logic clk;
  logic rst_n;

  lfg_ring_status_if status ();
  lfg_latch_if latch ();
  lfg_epoch_if epoch ();
  lfg_ctx_if ctx ();
  lfg_seek_if seek ();
  lfg_loop_init_if init ();
  lfg_bank_if bank ();
  lfg_rec_if obs_rec ();
  lfg_rec_if snap_rec ();
  lfg_loop_image_if loop_image ();
  lfg_rcfg_seq_if rcfg ();
  lfg_handover_if handover ();
  lfg_reg_if reg_bus ();
  logic [31:0] epoch_irq_set;
  logic [31:0] snap_irq_set;

  lfg_meas dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .status         (status),
      .latch          (latch),
      .epoch          (epoch),
      .ctx            (ctx),
      .seek           (seek),
      .init           (init),
      .image          (loop_image),
      .rcfg           (rcfg),
      .handover       (handover),
      .bank           (bank),
      .obs_rec        (obs_rec),
      .snap_rec       (snap_rec),
      .reg_bus        (reg_bus),
      .epoch_irq_set  (epoch_irq_set),
      .snap_irq_set   (snap_irq_set),
      .epoch_fix_valid(),
      .epoch_fix_index(),
      .epoch_fix_tick ()
  );

  // Scenario settings
  string           test_name;
  int unsigned     word_cycles;
  int unsigned     max_cycles;
  int unsigned     latch_delay_max;
  int unsigned     errors;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Ring writer
  logic        [TickW-1:0] wr_tick;
  logic                    writer_on;
  int unsigned             word_count;
  logic                    lose_time;

  assign status.time_valid = writer_on;
  assign status.wr_tick    = wr_tick;
  assign status.blk_done   = status.word_done && (wr_tick[SampleInBlockW-1:0] == '0);
  assign status.blk_num    = BlockW'((wr_tick >> SampleInBlockW) - 1);
  assign status.blk_slot   = '0;
  assign status.band_lost  = {NumBands{status.time_lost}};

  always @(posedge clk) begin
    if (!rst_n) begin
      status.word_done <= 1'b0;
      status.time_lost <= 1'b0;
      word_count       <= 0;
    end else begin
      status.word_done <= 1'b0;
      status.time_lost <= lose_time;
      if (writer_on && !lose_time) begin
        if (word_count + 1 >= word_cycles) begin
          word_count       <= 0;
          status.word_done <= 1'b1;
          wr_tick          <= wr_tick + SamplesPerWord;
        end else begin
          word_count <= word_count + 1;
        end
      end
    end
  end

  // Reference grid: 48-bit tick and 32-bit fraction
  logic            [79:0] grid_x;
  logic            [31:0] ref_period;
  logic            [31:0] ref_frac;
  logic                   grid_running;
  logic                   grid_enable;
  int unsigned            ref_index;
  longint unsigned        tick_of      [int unsigned];
  int unsigned            reached;
  int unsigned            reached_list [$];

  function automatic logic [TickW-1:0] pass_tick(input logic [TickW-1:0] tick);
    return {tick[TickW-1:6] + 1'b1, 6'b0};
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && grid_running && status.word_done && wr_tick == pass_tick(grid_x[79:32])) begin
      reached <= reached + 1;
      reached_list.push_back(ref_index);
      if (grid_enable) begin
        grid_x = grid_x + {16'h0, ref_period, 32'h0} + {48'h0, ref_frac};
        ref_index = ref_index + 1;
        tick_of[ref_index] = grid_x[79:32];
      end else begin
        grid_running <= 1'b0;
        ref_index = ref_index + 1;
      end
    end
  end

  // Register master
  task automatic reg_access(input logic write, input logic [19:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    reg_bus.req   <= 1'b1;
    reg_bus.write <= write;
    reg_bus.addr  <= addr;
    reg_bus.wdata <= wdata;
    reg_bus.wstrb <= strb;
    do @(posedge clk); while (!reg_bus.ack);
    rdata = reg_bus.rdata;
    err   = reg_bus.err;
    reg_bus.req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] wdata,
                           input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b1, addr, wdata, 4'hf, rdata, err);
    if (err != expect_err)
      fail($sformatf("write %h: err %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic reg_read(input logic [19:0] addr, output logic [31:0] rdata);
    logic err;
    reg_access(1'b0, addr, 32'h0, 4'h0, rdata, err);
    if (err) fail($sformatf("read %h answered PSLVERR", addr));
  endtask

  task automatic set_period(input logic [31:0] period, input logic [31:0] frac);
    reg_write(GridPage + 20'h04, period);
    reg_write(GridPage + 20'h08, frac);
    ref_period = period;
    ref_frac   = frac;
  endtask

  // Arm at the next word: the reference grid starts from FIRST
  task automatic arm(input logic [TickW-1:0] first);
    reg_write(GridPage + 20'h0c, first[31:0]);
    reg_write(GridPage + 20'h10, 32'(first[47:32]));
    @(posedge clk iff status.word_done === 1'b0);
    grid_x             = {first, 32'h0};
    tick_of[ref_index] = first;
    grid_enable        = 1'b1;
    reg_write(GridPage + 20'h00, 32'h1);
    grid_running = 1'b1;
  endtask

  task automatic disarm();
    reg_write(GridPage + 20'h00, 32'h0);
    grid_enable = 1'b0;
  endtask

  // Scheduler model
  logic        [NumChannels-1:0] tracking;
  logic        [      TickW-1:0] first_sample[NumChannels];
  int unsigned                   chan_next   [NumChannels];
  longint                        due_cycle   [NumChannels];
  logic        [NumChannels-1:0] member_q;
  typedef struct {
    int unsigned chan;
    int unsigned index;
  } latch_req_t;
  latch_req_t  latch_queue       [$];
  obs_t        sent_obs          [int unsigned][int unsigned];
  int unsigned halt_queue        [$];

  // Directed halts against a latch of the same channel: one in the latch's
  // own cycle, which the unit must keep, and one a cycle ahead of it, which
  // must leave the latch out
  int          halt_on_latch;
  int          halt_ahead_latch;
  int unsigned halts_on_latch;
  int unsigned halts_ahead_latch;
  logic        late_latch_q;
  logic        halt_busy;
  obs_t        late_obs_q;

  assign epoch.member = member_q;
  assign bank.active = '0;
  assign bank.flip_valid = 1'b0;
  assign bank.flip_chan = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_q <= '0;
    end else begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        member_q[chan] <= tracking[chan] && !tick_before(wr_tick, first_sample[chan]);
      end
    end
  end

  function automatic obs_t random_obs(input int unsigned chan, input int unsigned index);
    obs_t obs;
    obs                  = '0;
    obs.chan             = ChanW'(chan);
    obs.core.epoch       = index;
    obs.core.car_cycles  = $urandom;
    obs.core.car_phase   = $urandom;
    obs.core.code_period = $urandom;
    obs.core.chip        = ChipW'($urandom);
    obs.core.code_frac   = $urandom;
    obs.core.car_fw      = $urandom;
    obs.core.code_fw     = $urandom;
    obs.prompt_i         = AccW'($urandom);
    obs.prompt_q         = AccW'($urandom);
    obs.pscale           = 2'($urandom);
    obs.cn0              = Cn0W'($urandom);
    obs.lock             = LockW'($urandom);
    obs.slips            = SlipW'($urandom);
    return obs;
  endfunction

  // Latches are scheduled once the writer has passed the channel's next
  // epoch, after a random processing lag, and sent one per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      latch.valid      <= 1'b0;
      epoch.halt_valid <= 1'b0;
      late_latch_q     <= 1'b0;
      latch_queue.delete();
    end else begin
      latch.valid      <= 1'b0;
      epoch.halt_valid <= 1'b0;
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (tracking[chan] && tick_of.exists(
                chan_next[chan]
            ) && tick_before(
                tick_of[chan_next[chan]], wr_tick
            ) && !tick_before(
                tick_of[chan_next[chan]], first_sample[chan]
            )) begin
          if (due_cycle[chan] < 0) begin
            due_cycle[chan] = longint'(cycle) + longint'($urandom_range(latch_delay_max, 0));
          end else if (longint'(cycle) >= due_cycle[chan]) begin
            latch_queue.push_back('{chan, chan_next[chan]});
            chan_next[chan] = chan_next[chan] + 1;
            due_cycle[chan] = -1;
          end
        end
      end
      halt_busy = (halt_queue.size() != 0);
      if (halt_queue.size() != 0) begin
        epoch.halt_valid <= 1'b1;
        epoch.halt_chan  <= ChanW'(halt_queue.pop_front());
      end
      late_latch_q <= 1'b0;
      if (late_latch_q) begin
        latch.valid <= 1'b1;
        latch.obs   <= late_obs_q;
      end else if (latch_queue.size() != 0) begin
        latch_req_t request;
        obs_t obs;
        request = latch_queue.pop_front();
        if (tracking[request.chan]) begin
          obs = random_obs(request.chan, request.index);
          if (!halt_busy && request.chan == halt_ahead_latch) begin
            halt_now(request.chan);
            halt_ahead_latch = -1;
            halts_ahead_latch++;
            late_latch_q <= 1'b1;
            late_obs_q   <= obs;
          end else begin
            sent_obs[request.index][request.chan] = obs;
            latch.valid <= 1'b1;
            latch.obs   <= obs;
            if (!halt_busy && request.chan == halt_on_latch) begin
              halt_now(request.chan);
              halt_on_latch = -1;
              halts_on_latch++;
            end
          end
        end
      end
    end
  end

  function automatic void halt_now(input int unsigned chan);
    tracking[chan]  = 1'b0;
    due_cycle[chan] = -1;
    foreach (latch_queue[k]) begin
      if (latch_queue[k].chan == chan) latch_queue.delete(k);
    end
    epoch.halt_valid <= 1'b1;
    epoch.halt_chan  <= ChanW'(chan);
  endfunction

  // A halt drops the channel's queued latches first, so the model knows
  // exactly which records reached the unit
  task automatic halt_channel(input int unsigned chan);
    tracking[chan]  = 1'b0;
    due_cycle[chan] = -1;
    foreach (latch_queue[k]) begin
      if (latch_queue[k].chan == chan) latch_queue.delete(k);
    end
    repeat (3) @(posedge clk);
    halt_queue.push_back(chan);
  endtask

  // Context, seek, loop and request models
  localparam int unsigned ModelCodeLen = 10_230;
  localparam int unsigned ModelSecLen = 100;

  typedef struct {
    logic [AdvanceBits-1:0] advance;
    logic [ChipW-1:0]       chip;
    logic [SecIdxW-1:0]     sec;
    logic [PeriodW-1:0]     period;
    logic                   bank;
    code_state_t            answer;
  } seek_log_t;

  typedef struct {
    rseq_kind_e  kind;
    int unsigned chan;
    logic        err;
  } done_log_t;

  logic            [     BlockW-1:0] stamp_block_q;
  eng_state_t                        written_state;
  loop_words_t                       written_words;
  logic                              written_start;
  int unsigned                       writes;
  int unsigned                       releases;
  longint unsigned                   release_cycle;
  logic                              stamp_refuse;
  code_state_t                       seek_answer;
  logic            [AdvanceBits-1:0] seek_advance;
  logic            [      ChipW-1:0] seek_chip;
  logic            [    SecIdxW-1:0] seek_sec;
  logic            [    PeriodW-1:0] seek_period;
  logic                              seek_bank;
  seek_log_t                         seek_log      [          $];
  loop_words_t                       init_words;
  logic                              init_full;
  loop_image_t                       init_image;
  int unsigned                       inits;
  eng_state_t                        ctx_state     [NumChannels];
  loop_words_t                       ctx_words     [NumChannels];
  chan_status_t                      ctx_status    [NumChannels];
  loop_image_t                       loop_img      [NumChannels];
  logic                              read_hold;
  int unsigned                       read_log      [          $];
  done_log_t                         done_log      [          $];
  int unsigned                       ho_dones;
  logic                              ho_err_seen;
  logic            [            2:0] ho_cause_seen;

  initial begin
    ctx.stamp_ack = 1'b0;
    ctx.stamp_err = 1'b0;
    ctx.stamp_block = '0;
    ctx.rd_valid = 1'b0;
    ctx.rd_state = '0;
    ctx.rd_words = '0;
    ctx.rd_status = '0;
    ctx.wr_ack = 1'b0;
    seek.req_ready = 1'b0;
    seek.rsp_valid = 1'b0;
    seek.rsp_err = 1'b0;
    seek.rsp_base = '0;
    init.ack = 1'b0;
    loop_image.valid = 1'b0;
    loop_image.image = '0;
    rcfg.req = 1'b0;
    rcfg.cancel = 1'b0;
    rcfg.cancel_chan = '0;
    handover.req = 1'b0;
  end

  always @(posedge clk) begin
    ctx.stamp_ack    <= 1'b0;
    ctx.rd_valid     <= 1'b0;
    ctx.wr_ack       <= 1'b0;
    init.ack         <= 1'b0;
    loop_image.valid <= 1'b0;
    if (rst_n && ctx.stamp_req && !ctx.stamp_ack && $urandom_range(3, 0) == 0) begin
      ctx.stamp_ack <= 1'b1;
      ctx.stamp_err <= stamp_refuse || (ctx.stamp_kind == STAMP_START && tracking[ctx.stamp_chan]);
      ctx.stamp_block <= BlockW'(wr_tick >> SampleInBlockW) + 1'b1;
      stamp_block_q <= BlockW'(wr_tick >> SampleInBlockW) + 1'b1;
    end
    if (rst_n && ctx.rd_req && !ctx.rd_valid && !read_hold && $urandom_range(7, 0) == 0) begin
      ctx.rd_valid            <= 1'b1;
      ctx.rd_state            <= ctx_state[ctx.rd_chan];
      ctx.rd_state.next_epoch <= chan_next[ctx.rd_chan];
      ctx.rd_words            <= ctx_words[ctx.rd_chan];
      ctx.rd_status           <= ctx_status[ctx.rd_chan];
      read_log.push_back(ctx.rd_chan);
    end
    if (rst_n && ctx.wr_req && !ctx.wr_ack && $urandom_range(3, 0) == 0) begin
      ctx.wr_ack <= 1'b1;
      written_state = ctx.wr_state;
      written_words = ctx.wr_words;
      written_start = ctx.wr_start;
      ctx_state[ctx.wr_chan] = ctx.wr_state;
      ctx_words[ctx.wr_chan] = ctx.wr_words;
      writes++;
      if (ctx.wr_start && !stamp_refuse) begin
        tracking[ctx.wr_chan]         = 1'b1;
        first_sample[ctx.wr_chan]     = {stamp_block_q, 9'h0};
        chan_next[ctx.wr_chan]        = ctx.wr_state.next_epoch;
        due_cycle[ctx.wr_chan]        = -1;
        ctx_status[ctx.wr_chan].state = 2'd1;
        ctx_status[ctx.wr_chan].bank  = !ctx_status[ctx.wr_chan].bank;
      end
    end
    if (rst_n && ctx.release_req) begin
      releases++;
      release_cycle = cycle;
    end
    if (rst_n && init.req && !init.ack && $urandom_range(5, 0) == 0) begin
      init.ack <= 1'b1;
      init_words = init.words;
      init_full  = init.full;
      init_image = init.image;
      inits++;
    end
    if (rst_n && loop_image.req && !loop_image.valid && $urandom_range(4, 0) == 0) begin
      loop_image.valid <= 1'b1;
      loop_image.image <= loop_img[loop_image.chan];
    end
    if (rst_n && rcfg.done) begin
      done_log.push_back('{rcfg.done_kind, int'(rcfg.done_chan), rcfg.done_err});
    end
    if (rst_n && handover.done) begin
      ho_dones++;
      ho_err_seen   = handover.err;
      ho_cause_seen = handover.cause;
    end
  end

  // The code generator's seek: the base two chips behind the prompt that
  // moves the given advance on, with one code and secondary length for all
  function automatic code_state_t model_seek(
      input logic [ChipW-1:0] chip, input logic [SecIdxW-1:0] sec, input logic [PeriodW-1:0] period,
      input logic [AdvanceBits-1:0] advance);
    longint unsigned total, periods, prompt;
    code_state_t base;
    total   = longint'(chip) + longint'(advance);
    periods = total / ModelCodeLen;
    prompt  = total % ModelCodeLen;
    base    = {$urandom, $urandom, $urandom, $urandom};
    if (prompt >= 2) begin
      base.chip   = ChipW'(prompt - 2);
      base.period = period + PeriodW'(periods);
      base.sec    = SecIdxW'((longint'(sec) + periods) % ModelSecLen);
    end else begin
      base.chip   = ChipW'(prompt + ModelCodeLen - 2);
      base.period = period + PeriodW'(periods) - 1;
      base.sec    = SecIdxW'((longint'(sec) + periods + ModelSecLen - 1) % ModelSecLen);
    end
    return base;
  endfunction

  // One seek at a time, answered after up to 300 cycles
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        seek.req_ready <= 1'b0;
        continue;
      end
      seek.req_ready <= 1'b1;
      @(posedge clk iff (seek.req_valid && seek.req_ready) || !rst_n);
      if (!rst_n) continue;
      seek.req_ready <= 1'b0;
      seek_advance = seek.advance;
      seek_chip    = seek.chip;
      seek_sec     = seek.sec;
      seek_period  = seek.period;
      seek_bank    = seek.bank;
      seek_answer  = model_seek(seek.chip, seek.sec, seek.period, seek.advance);
      seek_log.push_back('{seek.advance, seek.chip, seek.sec, seek.period, seek.bank, seek_answer});
      repeat ($urandom_range(300, 1)) @(posedge clk);
      seek.rsp_valid <= 1'b1;
      seek.rsp_base  <= seek_answer;
      seek.rsp_err   <= 1'b0;
      @(posedge clk);
      seek.rsp_valid <= 1'b0;
    end
  end

  // Snapshot ring: the answer comes five cycles after the offer, and every
  // beat is taken as it comes
  logic                    snap_refuse;
  int unsigned             snap_drops;
  int unsigned             snap_offer_age;
  longint unsigned         snap_offer_cycle;
  logic            [127:0] snap_beats_q     [$];
  logic            [127:0] snap_records     [$] [$];
  logic                    snap_in_unit;

  assign snap_rec.beat_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_rec.unit_ready  <= 1'b0;
      snap_rec.unit_accept <= 1'b0;
      snap_offer_age = 0;
      snap_in_unit   = 1'b0;
      snap_beats_q.delete();
    end else begin
      snap_rec.unit_ready  <= 1'b0;
      snap_rec.unit_accept <= 1'b0;
      if (snap_rec.unit_valid && !snap_rec.unit_ready) begin
        if (snap_offer_age == 0) snap_offer_cycle = cycle;
        if (snap_rec.unit_beats != 10'd9)
          fail($sformatf("snapshot unit of %0d beats", snap_rec.unit_beats));
        if (snap_in_unit) fail("snapshot offer inside a unit");
        snap_offer_age++;
        if (snap_offer_age == 5) begin
          snap_rec.unit_ready  <= 1'b1;
          snap_rec.unit_accept <= !snap_refuse;
          if (snap_refuse) snap_drops++;
          else snap_in_unit = 1'b1;
          snap_offer_age = 0;
        end
      end
      if (snap_rec.beat_valid) begin
        if (!snap_in_unit) fail("snapshot beat outside an accepted unit");
        snap_beats_q.push_back(snap_rec.beat_data);
        if (snap_rec.beat_last != (snap_beats_q.size() == 9)) fail("snapshot beat_last misplaced");
        if (snap_rec.beat_last) begin
          snap_records.push_back(snap_beats_q);
          snap_beats_q.delete();
          snap_in_unit = 1'b0;
        end
      end
    end
  end

  // DMA model and scoreboard
  logic                dma_stall;
  logic                dma_refuse;
  int unsigned         published;
  int unsigned         dropped_seen;
  int unsigned         last_published;
  logic                any_published;
  logic        [127:0] unit_beats_q   [$];
  int unsigned         beats_expected;
  logic                in_unit;

  always @(posedge clk) begin
    if (!rst_n) begin
      obs_rec.unit_ready  <= 1'b0;
      obs_rec.unit_accept <= 1'b0;
      obs_rec.beat_ready  <= 1'b0;
      in_unit = 1'b0;
      unit_beats_q.delete();
    end else begin
      obs_rec.unit_ready  <= 1'b0;
      obs_rec.unit_accept <= 1'b0;
      obs_rec.beat_ready  <= !dma_stall && ($urandom_range(3, 0) != 0);
      if (obs_rec.unit_valid && obs_rec.unit_ready) begin
        if (obs_rec.unit_accept) begin
          in_unit = 1'b1;
          beats_expected = obs_rec.unit_beats;
          unit_beats_q.delete();
        end
      end else if (obs_rec.unit_valid && !dma_stall && $urandom_range(3, 0) == 0) begin
        obs_rec.unit_ready  <= 1'b1;
        obs_rec.unit_accept <= !dma_refuse;
      end
      if (obs_rec.beat_valid && obs_rec.beat_ready) begin
        if (!in_unit) fail("beat outside a unit");
        unit_beats_q.push_back(obs_rec.beat_data);
        if (obs_rec.beat_last) begin
          if (unit_beats_q.size() != beats_expected) fail("unit length differs from unit_beats");
          check_epoch();
          in_unit = 1'b0;
        end
      end
    end
  end

  task automatic check_epoch();
    logic [127:0] beat0;
    logic [127:0] beat1;
    int unsigned count;
    int unsigned index;
    logic [47:0] tick;
    logic [95:0] mask;
    logic [95:0] expected_mask;
    int unsigned record;
    obs_t row[int unsigned];
    beat0 = unit_beats_q[0];
    beat1 = unit_beats_q[1];
    count = beat0[11:4];
    tick  = beat0[63:16];
    index = beat0[95:64];
    mask  = beat1[95:0];
    if (beat0[3:0] != 4'h8 || beat0[15:12] != 0 || beat1[127:96] != 0)
      fail("bad header type or zero bits");
    if (!tick_of.exists(index) || tick != tick_of[index]) begin
      fail($sformatf(
           "epoch %0d tick %0d, reference %0d",
           index,
           tick,
           tick_of.exists(
               index
           ) ? tick_of[index] : 0
           ));
    end
    if (any_published && index <= last_published)
      fail($sformatf("epoch %0d after %0d", index, last_published));
    if (beat0[127:96] < dropped_seen) fail("header drop count went backwards");
    dropped_seen   = beat0[127:96];
    last_published = index;
    any_published  = 1'b1;
    published++;
    expected_mask = '0;
    if (sent_obs.exists(index)) begin
      row = sent_obs[index];
      foreach (row[chan]) expected_mask[chan] = 1'b1;
    end
    if (mask != expected_mask)
      fail($sformatf("epoch %0d mask %h, expected %h", index, mask, expected_mask));
    if ($countones(mask) != count) fail("header count differs from the mask");
    record = 0;
    for (int chan = 0; chan < 96; chan++) begin
      if (mask[chan] && sent_obs.exists(index) && sent_obs[index].exists(chan)) begin
        check_record(unit_beats_q[2+2*record], unit_beats_q[3+2*record], sent_obs[index][chan]);
        record++;
      end
    end
    sent_obs.delete(index);
  endtask

  task automatic check_record(input logic [127:0] beat0, input logic [127:0] beat1,
                              input obs_t obs);
    logic ok;
    ok = beat0[3:0] == 4'h1 && beat0[7:4] == obs.lock && beat0[14:8] == obs.chan &&
        beat0[15] == 1'b0 && beat0[29:16] == obs.core.chip && beat0[31:30] == obs.pscale &&
        beat0[63:32] == obs.core.code_frac && beat0[95:64] == obs.core.car_phase &&
        beat0[127:96] == obs.core.car_cycles && beat1[15:0] == obs.core.code_period[15:0] &&
        beat1[31:16] == obs.slips && beat1[63:32] == obs.core.car_fw &&
        beat1[87:64] == obs.prompt_i && beat1[111:88] == obs.prompt_q &&
        beat1[127:112] == obs.cn0;
    if (!ok) fail($sformatf("record of channel %0d differs: %h %h", obs.chan, beat1, beat0));
  endtask

  // Scenario helpers
  task automatic run_ticks(input longint unsigned ticks);
    logic [TickW-1:0] stop;
    stop = wr_tick + TickW'(ticks);
    while (tick_before(wr_tick, stop)) @(posedge clk);
  endtask

  task automatic wait_epochs(input int unsigned count);
    int unsigned target;
    target = reached + count;
    while (reached < target) @(posedge clk);
  endtask

  task automatic reset_models();
    tracking = '0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      first_sample[chan] = '0;
      chan_next[chan]    = 0;
      due_cycle[chan]    = -1;
    end
    sent_obs.delete();
    halt_queue.delete();
    halt_on_latch     = -1;
    halt_ahead_latch  = -1;
    halts_on_latch    = 0;
    halts_ahead_latch = 0;
    tick_of.delete();
    reached_list.delete();
    ref_index     = 0;
    grid_running  = 1'b0;
    grid_enable   = 1'b0;
    reached       = 0;
    published     = 0;
    dropped_seen  = 0;
    any_published = 1'b0;
    ref_period    = Period1k;
    ref_frac      = 0;
  endtask

  task automatic track_from_reset(input int unsigned channels);
    for (int chan = 0; chan < channels && chan < NumChannels; chan++) begin
      tracking[chan]     = 1'b1;
      first_sample[chan] = '0;
      chan_next[chan]    = ref_index;
    end
  endtask

  // Drain: stop the grid, let the last epoch complete and check that every
  // reached epoch was published or counted as dropped
  task automatic drain_and_count();
    logic [31:0] value;
    logic [31:0] drops;
    disarm();
    while (grid_running) @(posedge clk);
    repeat (4 * latch_delay_max + 4000) @(posedge clk);
    reg_read(GridPage + 20'h28, drops);
    reg_read(GridPage + 20'h24, value);
    if (value != published) fail($sformatf("PUBLISHED %0d, scoreboard saw %0d", value, published));
    if (published + drops != reached) begin
      fail($sformatf("%0d reached, %0d published, %0d dropped", reached, published, drops));
    end
    reg_read(GridPage + 20'h14, value);
    if (value[7:4] != 0) fail($sformatf("%0d slots still in use", value[7:4]));
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    reg_bus.req = 1'b0;
    repeat (5) @(posedge clk);
    reset_models();
    rst_n = 1'b1;
  endtask

  // Start or restore request through the restore slot
  task automatic write_image(input logic [TickW-1:0] t_src, input logic [63:0] carrier,
                             input logic [ChipW-1:0] chip, input logic [31:0] frac,
                             input logic [31:0] period, input logic [SecIdxW-1:0] sec,
                             input logic [31:0] car_fw, input logic [31:0] code_fw);
    reg_write(SlotPage + 20'h00, t_src[31:0]);
    reg_write(SlotPage + 20'h04, 32'(t_src[47:32]));
    reg_write(SlotPage + 20'h08, carrier[31:0]);
    reg_write(SlotPage + 20'h0c, carrier[63:32]);
    reg_write(SlotPage + 20'h10, 32'(chip));
    reg_write(SlotPage + 20'h14, frac);
    reg_write(SlotPage + 20'h18, period);
    reg_write(SlotPage + 20'h1c, 32'(sec));
    reg_write(SlotPage + 20'h20, car_fw);
    reg_write(SlotPage + 20'h24, code_fw);
  endtask

  task automatic request(input int unsigned chan, input logic restore,
                         output logic [31:0] status_word);
    int unsigned guard;
    reg_write(GridPage + 20'h40, {23'h0, restore, 1'b0, 7'(chan)});
    guard = 0;
    do begin
      reg_read(GridPage + 20'h44, status_word);
      guard++;
    end while (status_word[0] && guard < 2000);
    if (status_word[0]) fail("sequencer still busy");
  endtask

  // Independent propagation in 128-bit arithmetic
  task automatic start_and_check(input int unsigned chan, input logic restore,
                                 input longint unsigned age);
    logic [TickW-1:0] t_src;
    logic [63:0] carrier;
    logic [ChipW-1:0] chip;
    logic [31:0] frac, period, car_fw, code_fw, status_word, value;
    logic [SecIdxW-1:0] sec;
    logic [127:0] elapsed, car_new, code_sum, carrier_step;
    int unsigned writes_before, inits_before;
    int unsigned expect_next;
    t_src   = wr_tick - TickW'(age);
    carrier = {$urandom, $urandom};
    chip    = ChipW'($urandom_range(10229, 0));
    frac    = $urandom;
    period  = $urandom;
    sec     = SecIdxW'($urandom_range(99, 0));
    car_fw  = $urandom;
    code_fw = $urandom_range(32'h4400_0000, 0);
    write_image(t_src, carrier, chip, frac, period, sec, car_fw, code_fw);
    writes_before = writes;
    inits_before  = inits;
    request(chan, restore, status_word);
    if (status_word[1]) begin
      fail($sformatf("request for channel %0d failed, cause %0d", chan, status_word[4:2]));
      return;
    end
    elapsed = 128'({stamp_block_q, 9'h0} - t_src) & ((128'h1 << 48) - 1);
    carrier_step = elapsed * {{96{car_fw[31]}}, car_fw};
    car_new = (128'(carrier) + carrier_step) & ((128'h1 << 64) - 1);
    code_sum = 128'(frac) + elapsed * 128'(code_fw);
    if (writes != writes_before + 1 || inits != inits_before + 1)
      fail("no context write or loop init");
    if ({written_state.car_cycles, written_state.car_phase} !== car_new[63:0]) begin
      fail($sformatf(
           "carrier %h, reference %h",
           {
             written_state.car_cycles, written_state.car_phase
           },
           car_new[63:0]
           ));
    end
    if (written_state.code_frac !== code_sum[31:0]) fail("code fraction differs");
    if (seek_advance !== code_sum[71:32]) begin
      fail($sformatf("advance %0d, reference %0d", seek_advance, code_sum[71:32]));
    end
    if (seek_chip !== chip || seek_sec !== sec || seek_period !== period)
      fail("seek origin differs");
    if (seek_bank !== !restore) fail("seek bank differs");
    if (written_state.code !== seek_answer) fail("code state is not the seek answer");
    if (written_state.partial !== 1'b1 || written_state.acc !== '0)
      fail("partial flag or sums wrong");
    if (written_words.car_fw !== car_fw || written_words.code_fw !== code_fw) fail("words differ");
    if (init_words.car_fw !== car_fw || init_words.code_fw !== code_fw)
      fail("loop init words differ");
    if (written_start !== !restore) fail("wr_start differs");
    if (!restore) begin
      // First epoch at or after the first sample, from the reference grid
      expect_next = ref_index;
      for (int unsigned index = ref_index; index > 0 && tick_of.exists(index - 1); index--) begin
        if (!tick_before(tick_of[index-1], {stamp_block_q, 9'h0})) expect_next = index - 1;
      end
      if (tick_of.exists(ref_index) && tick_before(tick_of[ref_index], {stamp_block_q, 9'h0})) begin
        expect_next = ref_index + 1;
      end
      if (written_state.next_epoch !== expect_next) begin
        fail(
            $sformatf(
            "channel %0d next epoch %0d, reference %0d", chan, written_state.next_epoch, expect_next
            ));
      end
    end
    reg_read(GridPage + 20'h48, value);
    if (value !== stamp_block_q[31:0]) fail("SEQ_STAMP_LO differs");
    reg_read(GridPage + 20'h4c, value);
    if (value !== 32'(stamp_block_q[BlockW-1:32])) fail("SEQ_STAMP_HI differs");
    if (!restore) begin
      reg_read(GridPage + 20'h50, value);
      if (value !== expect_next) fail($sformatf("SEQ_EPOCH %0d, reference %0d", value, expect_next));
    end
  endtask

  // Pending epoch registers between two epochs, against the reference grid
  task automatic check_pending();
    logic [31:0] status_word;
    logic [31:0] index;
    logic [31:0] tick_low;
    logic [31:0] tick_high;
    reg_read(GridPage + 20'h14, status_word);
    reg_read(GridPage + 20'h18, index);
    reg_read(GridPage + 20'h1c, tick_low);
    reg_read(GridPage + 20'h20, tick_high);
    if (!status_word[0]) fail("no epoch fixed between two epochs");
    if (index == 0 || !tick_of.exists(index - 1)) begin
      fail($sformatf("NEXT_INDEX %0d has no fixed epoch in the reference", index));
    end else if ({tick_high[15:0], tick_low} != tick_of[index-1]) begin
      fail($sformatf("NEXT_TICK %0d, reference %0d for epoch %0d", {tick_high[15:0], tick_low},
                     tick_of[index-1], index - 1));
    end
  endtask

  // Scenarios
  task automatic scenario_grid(input int unsigned epochs, input logic [31:0] period,
                               input logic [31:0] frac);
    set_period(period, frac);
    track_from_reset(8);
    arm(wr_tick + 48'd50_000 + period);
    wait_epochs(epochs / 2);
    // Steer between epochs; the reference takes it at the next reach
    run_ticks(period / 2);
    check_pending();
    set_period((period == 32'd40_920_000) ? period - 1 : period + 1, frac ^ 32'h5555_5555);
    wait_epochs(epochs - epochs / 2);
    drain_and_count();
    if (published < epochs - 2) fail($sformatf("only %0d epochs published", published));
  endtask

  logic [31:0] status_word_g;

  task automatic scenario_halt();
    set_period(Period1k, 32'h1234_5678);
    track_from_reset(NumChannels);
    arm(wr_tick + 48'd45_000);
    wait_epochs(3);
    run_ticks(100);
    halt_channel(5);
    halt_channel(NumChannels - 1);
    wait_epochs(3);
    drain_and_count();
    reg_read(GridPage + 20'h28, status_word_g);
    if (status_word_g != 0) fail("epochs dropped");
  endtask

  task automatic scenario_latch_halt();
    set_period(Period1k, 32'h0bad_f00d);
    track_from_reset(NumChannels);
    arm(wr_tick + 48'd45_000);
    wait_epochs(3);

    // Halt in the latch's own cycle
    halt_on_latch = 2;
    while (halt_on_latch >= 0) @(posedge clk);
    wait_epochs(1);

    // Halt one cycle ahead of the latch
    halt_ahead_latch = 6;
    while (halt_ahead_latch >= 0) @(posedge clk);
    wait_epochs(1);

    // Both again, back to back
    halt_on_latch = NumChannels - 1;
    while (halt_on_latch >= 0) @(posedge clk);
    halt_ahead_latch = NumChannels - 2;
    while (halt_ahead_latch >= 0) @(posedge clk);
    wait_epochs(3);
    drain_and_count();
    reg_read(GridPage + 20'h28, status_word_g);
    if (status_word_g != 0) fail("epochs dropped");
    if (halts_on_latch != 2 || halts_ahead_latch != 2) begin
      fail($sformatf(
           "%0d halts on a latch and %0d ahead of one, expected 2 and 2",
           halts_on_latch,
           halts_ahead_latch
           ));
    end
  endtask

  task automatic scenario_late_start();
    set_period(Period1k, 32'hc000_0000);
    track_from_reset(NumChannels / 2);
    arm(wr_tick + 48'd45_000);
    wait_epochs(6);
    run_ticks(12_345);
    start_and_check(NumChannels - 3, 1'b0, 1_000);
    wait_epochs(2);
    // A start whose first sample lands just past an epoch tick
    while (!(tick_of.exists(
        ref_index
    ) && tick_before(
        tick_of[ref_index], wr_tick + 700
    ) && !tick_before(
        tick_of[ref_index], wr_tick + 200
    )))
      @(posedge clk);
    start_and_check(NumChannels - 2, 1'b0, 5_000);
    wait_epochs(4);
    drain_and_count();
    reg_read(GridPage + 20'h28, status_word_g);
    if (status_word_g != 0) fail("epochs dropped");
  endtask

  task automatic scenario_prop();
    set_period(Period1k, 0);
    track_from_reset(4);
    arm(wr_tick + 48'd45_000);
    for (int k = 0; k < 6; k++) begin
      start_and_check(10 + k, 1'b0, (k == 0) ? 0 : $urandom_range(40_000_000, 1));
    end
    // Restores of a tracking channel keep its next epoch
    for (int k = 0; k < 3; k++) begin
      int unsigned next_before;
      next_before = chan_next[1];
      start_and_check(1, 1'b1, $urandom_range(4_000_000, 1));
      if (written_state.next_epoch != next_before) fail("restore changed the next epoch");
    end
    // A source in the future is refused, and a start of a tracking channel too
    write_image(wr_tick + 48'd100_000, 64'h0, '0, 0, 0, '0, 0, 0);
    request(20, 1'b0, status_word_g);
    if (!status_word_g[1] || status_word_g[4:2] != 3'd2) fail("out-of-range source not refused");
    request(1, 1'b0, status_word_g);
    if (!status_word_g[1] || status_word_g[4:2] != 3'd1) fail("stamp refusal not reported");
    // Slot and command locked while busy
    reg_write(GridPage + 20'h40, 32'd21);
    reg_write(SlotPage + 20'h00, 32'h1, 1'b1);
    reg_write(GridPage + 20'h40, 32'd22, 1'b1);
    do reg_read(GridPage + 20'h44, status_word_g); while (status_word_g[0]);
    reg_write(GridPage + 20'h40, 32'(NumChannels), 1'b1);
    drain_and_count();
  endtask

  task automatic scenario_stall(input int unsigned stall_ms, input logic expect_drops);
    logic [31:0] drops;
    set_period(Period1k, 0);
    track_from_reset(NumChannels);
    arm(wr_tick + 48'd45_000);
    wait_epochs(3);
    dma_stall = 1'b1;
    run_ticks(longint'(stall_ms) * TicksPerMs);
    dma_stall = 1'b0;
    wait_epochs(3);
    drain_and_count();
    reg_read(GridPage + 20'h28, drops);
    if (expect_drops && drops == 0) fail("a long stall dropped nothing");
    if (!expect_drops && drops != 0)
      fail($sformatf("%0d epochs dropped in a %0d ms stall", drops, stall_ms));
    $display("stall of %0d ms: %0d published, %0d dropped", stall_ms, published, drops);
  endtask

  task automatic scenario_refuse();
    logic [31:0] drops;
    set_period(Period1k, 0);
    track_from_reset(8);
    arm(wr_tick + 48'd45_000);
    wait_epochs(2);
    dma_refuse = 1'b1;
    wait_epochs(3);
    dma_refuse = 1'b0;
    wait_epochs(2);
    drain_and_count();
    reg_read(GridPage + 20'h28, drops);
    if (drops < 2) fail("refused epochs not counted");
  endtask

  task automatic scenario_time_lost();
    logic [31:0] value;
    int unsigned index_before;
    set_period(Period1k, 32'h8000_0000);
    track_from_reset(NumChannels);
    arm(wr_tick + 48'd45_000);
    wait_epochs(4);
    run_ticks(3_000);
    // Time lost: every channel halts, the reference grid stops
    index_before = ref_index;
    lose_time = 1'b1;
    @(posedge clk);
    lose_time = 1'b0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (tracking[chan]) begin
        tracking[chan] = 1'b0;
        halt_queue.push_back(chan);
      end
    end
    latch_queue.delete();
    grid_running = 1'b0;
    repeat (200) @(posedge clk);
    reg_read(GridPage + 20'h00, value);
    if (value[0]) fail("ENABLE still set after time lost");
    reg_read(GridPage + 20'h14, value);
    if (!value[2] || value[0]) fail($sformatf("GRID_STATUS %h after time lost", value));
    reg_read(GridPage + 20'h18, value);
    if (value != index_before) fail($sformatf("NEXT_INDEX %0d, expected %0d", value, index_before));
    reg_read(GridPage + 20'h28, value);
    if (value == 0) fail("no open epoch dropped at time lost");
    // Resync to a new time base and re-arm
    wr_tick = wr_tick + 48'd1_000_000;
    for (int unsigned index = index_before; tick_of.exists(index); index++) tick_of.delete(index);
    sent_obs.delete();
    reached = published + value;
    for (int chan = 0; chan < 8; chan++) begin
      tracking[chan]     = 1'b1;
      first_sample[chan] = wr_tick;
      chan_next[chan]    = index_before;
    end
    // An arm too close to the writer is refused
    reg_write(GridPage + 20'h0c, wr_tick[31:0] + 32'd1000);
    reg_write(GridPage + 20'h10, 32'(wr_tick[47:32]));
    reg_write(GridPage + 20'h00, 32'h1);
    repeat (4 * word_cycles + 20) @(posedge clk);
    reg_read(GridPage + 20'h14, value);
    if (!value[1]) fail("early arm not refused");
    arm(wr_tick + 48'd60_000);
    // The arm's write to EPOCH_CTRL clears the refused and stopped bits
    reg_read(GridPage + 20'h14, value);
    if (value[2:1] != 2'b00) fail($sformatf("GRID_STATUS %h after a re-arm", value));
    wait_epochs(4);
    drain_and_count();
  endtask

  task automatic scenario_reset();
    logic [31:0] value;
    set_period(Period1k, 0);
    track_from_reset(NumChannels);
    arm(wr_tick + 48'd45_000);
    wait_epochs(2);
    run_ticks(20_000);
    // Reset in mid-traffic, then an access in the first cycle after it
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_models();
    rst_n <= 1'b1;
    @(posedge clk);
    reg_read(GridPage + 20'h04, value);
    if (value != Period1k) fail("EPOCH_PERIOD not at its reset value");
    reg_read(GridPage + 20'h18, value);
    if (value != 0) fail("NEXT_INDEX not zero after reset");
    track_from_reset(NumChannels);
    arm(wr_tick + 48'd45_000);
    wait_epochs(3);
    drain_and_count();
  endtask

  // Requests from the reconfiguration and acquisition models
  bit sending = 1'b0;

  task automatic rcfg_send(input rseq_kind_e kind, input int unsigned chan, input int unsigned slot,
                           input logic to_ring, input logic [BlockW-1:0] block, input logic bank);
    sending = 1'b1;
    rcfg.req     <= 1'b1;
    rcfg.kind    <= kind;
    rcfg.chan    <= ChanW'(chan);
    rcfg.slot    <= GuardSlotW'(slot);
    rcfg.to_ring <= to_ring;
    rcfg.block   <= block;
    rcfg.bank    <= bank;
    do @(posedge clk); while (!rcfg.ack);
    sending = 1'b0;
  endtask

  task automatic wait_done(input int unsigned count);
    int unsigned guard;
    guard = 0;
    while (done_log.size() < count && guard < 200_000) begin
      @(posedge clk);
      guard++;
    end
    if (done_log.size() < count)
      fail($sformatf("%0d of %0d requests done", done_log.size(), count));
  endtask

  task automatic check_done(input int unsigned index, input rseq_kind_e kind,
                            input int unsigned chan, input logic err);
    if (index >= done_log.size()) begin
      fail($sformatf("no done %0d", index));
    end else if (done_log[index].kind != kind || done_log[index].chan != chan ||
                 done_log[index].err != err) begin
      fail($sformatf(
           "done %0d: kind %0d channel %0d err %0b, expected %0d %0d %0b",
           index,
           done_log[index].kind,
           done_log[index].chan,
           done_log[index].err,
           kind,
           chan,
           err
           ));
    end
  endtask

  // Channel state that a snapshot reads, random but inside the code
  task automatic random_channel(input int unsigned chan, input int chip = -1);
    ctx_state[chan]             = '0;
    ctx_state[chan].car_cycles  = $urandom;
    ctx_state[chan].car_phase   = $urandom;
    ctx_state[chan].code_frac   = $urandom;
    ctx_state[chan].code        = {$urandom, $urandom, $urandom, $urandom};
    ctx_state[chan].code.chip   = ChipW'((chip >= 0) ? chip : $urandom_range(ModelCodeLen - 1, 0));
    ctx_state[chan].code.sec    = SecIdxW'($urandom_range(ModelSecLen - 1, 0));
    ctx_state[chan].code.period = $urandom;
    ctx_words[chan].car_fw      = $urandom;
    ctx_words[chan].code_fw     = $urandom_range(32'h4400_0000, 0);
    ctx_status[chan].state      = 2'd2;
    ctx_status[chan].bank       = 1'($urandom);
    ctx_status[chan].pending    = 1'($urandom);
    ctx_status[chan].guard_open = 1'($urandom);
    chan_next[chan]             = $urandom_range(100_000, 0);
    for (int word = 0; word < LoopImageWords; word++) loop_img[chan][32*word+:32] = $urandom;
  endtask

  typedef logic [31:0] image_words_t[32];
  typedef logic [127:0] record_t[9];

  // State image at the start of a block, as the specification's Snapshots
  // subsection builds it: the prompt two chips on from the base
  function automatic image_words_t expected_image(input int unsigned chan,
                                                  input logic [BlockW-1:0] block);
    image_words_t words;
    logic [TickW-1:0] t_src;
    longint unsigned chip, period, sec;
    t_src  = {block, 9'h0};
    chip   = ctx_state[chan].code.chip + 2;
    period = ctx_state[chan].code.period;
    sec    = ctx_state[chan].code.sec;
    if (chip >= ModelCodeLen) begin
      chip   = chip - ModelCodeLen;
      period = period + 1;
      sec    = (sec + 1 == ModelSecLen) ? 0 : sec + 1;
    end
    words[0]  = t_src[31:0];
    words[1]  = 32'(t_src[47:32]);
    words[2]  = ctx_state[chan].car_phase;
    words[3]  = ctx_state[chan].car_cycles;
    words[4]  = 32'(chip);
    words[5]  = ctx_state[chan].code_frac;
    words[6]  = 32'(period);
    words[7]  = 32'(sec);
    words[8]  = ctx_words[chan].car_fw;
    words[9]  = ctx_words[chan].code_fw;
    words[10] = chan_next[chan];
    words[11] = 32'h1;
    for (int word = 0; word < LoopImageWords; word++) words[12+word] = loop_img[chan][32*word+:32];
    return words;
  endfunction

  function automatic record_t expected_record(
      input int unsigned chan, input int unsigned source, input int unsigned slot,
      input logic [BlockW-1:0] block, input image_words_t words);
    record_t rec;
    rec[0]        = '0;
    rec[0][3:0]   = 4'h2;
    rec[0][6:4]   = 3'(ctx_status[chan].state);
    rec[0][7]     = ctx_status[chan].bank;
    rec[0][14:8]  = 7'(chan);
    rec[0][15]    = ctx_status[chan].pending;
    rec[0][17:16] = 2'(source);
    rec[0][18]    = ctx_status[chan].guard_open;
    rec[0][22:20] = (source == 1) ? 3'(slot) : 3'h0;
    rec[0][62:24] = block;
    for (int beat = 1; beat < 9; beat++) begin
      for (int j = 0; j < 4; j++) rec[beat][32*j+:32] = words[4*(beat-1)+j];
    end
    return rec;
  endfunction

  task automatic check_snap_record(input int unsigned index, input record_t expected,
                                   input string label);
    if (index >= snap_records.size()) begin
      fail($sformatf("%s: no record %0d", label, index));
      return;
    end
    for (int beat = 0; beat < 9; beat++) begin
      if (snap_records[index][beat] !== expected[beat]) begin
        fail($sformatf(
             "%s: beat %0d is %h, expected %h",
             label,
             beat,
             snap_records[index][beat],
             expected[beat]
             ));
      end
    end
  endtask

  // Independent propagation of an image to the first sample of a block
  task automatic check_propagation(input image_words_t words, input logic [BlockW-1:0] block,
                                   input logic bank, input string label);
    logic [TickW-1:0] t_src;
    logic [127:0] elapsed, carrier_step, car_new, code_sum;
    seek_log_t last;
    t_src = {words[1][15:0], words[0]};
    elapsed = 128'({block, 9'h0} - t_src) & ((128'h1 << 48) - 1);
    carrier_step = elapsed * {{96{words[8][31]}}, words[8]};
    car_new = (128'({words[3], words[2]}) + carrier_step) & ((128'h1 << 64) - 1);
    code_sum = 128'(words[5]) + elapsed * 128'(words[9]);
    if ({written_state.car_cycles, written_state.car_phase} !== car_new[63:0])
      fail($sformatf(
           "%s: carrier %h, reference %h",
           label,
           {
             written_state.car_cycles, written_state.car_phase
           },
           car_new[63:0]
           ));
    if (written_state.code_frac !== code_sum[31:0]) fail({label, ": code fraction differs"});
    if (seek_log.size() == 0) begin
      fail({label, ": no seek"});
      return;
    end
    last = seek_log[0];
    if (last.advance !== code_sum[71:32] || last.chip !== words[4][ChipW-1:0] ||
        last.sec !== words[7][SecIdxW-1:0] || last.period !== words[6] || last.bank !== bank)
      fail($sformatf(
           "%s: seek %0d from %0d/%0d/%0d bank %0b",
           label,
           last.advance,
           last.chip,
           last.period,
           last.sec,
           last.bank
           ));
    if (written_state.code !== last.answer) fail({label, ": code state is not the seek answer"});
    if (written_state.partial !== 1'b1 || written_state.acc !== '0)
      fail({label, ": partial flag or sums wrong"});
    if (written_words.car_fw !== words[8] || written_words.code_fw !== words[9])
      fail({label, ": words differ"});
    if (init_words.car_fw !== words[8] || init_words.code_fw !== words[9])
      fail({label, ": loop init words differ"});
  endtask

  function automatic logic [BlockW-1:0] current_block();
    return BlockW'(wr_tick >> SampleInBlockW);
  endfunction

  task automatic setup_snapshots();
    set_period(Period1k, 0);
    track_from_reset(8);
    arm(wr_tick + 48'd45_000);
  endtask

  // Software snapshots, one with the prompt crossing a period end
  task automatic scenario_snap_soft();
    image_words_t words;
    int chips[4];
    setup_snapshots();
    chips = '{ModelCodeLen - 1, ModelCodeLen - 2, 0, -1};
    for (int k = 0; k < 4; k++) begin
      random_channel(3, chips[k]);
      seek_log.delete();
      rcfg_send(RSEQ_SOFT_SNAP, 3, 0, 1'b0, '0, 1'b0);
      wait_done(k + 1);
      check_done(k, RSEQ_SOFT_SNAP, 3, 1'b0);
      repeat (4) @(posedge clk);
      words = expected_image(3, stamp_block_q);
      check_snap_record(k, expected_record(3, 0, 0, stamp_block_q, words), "software snapshot");
      if (seek_log.size() != 1 || seek_log[0].bank !== ctx_status[3].bank)
        fail("prompt seek not in the active bank");
      if (releases != k + 1 || release_cycle >= snap_offer_cycle)
        fail("software snapshot not released once before its record");
    end
    // A refused stamp makes no record
    stamp_refuse = 1'b1;
    rcfg_send(RSEQ_SOFT_SNAP, 4, 0, 1'b0, '0, 1'b0);
    wait_done(5);
    stamp_refuse = 1'b0;
    check_done(4, RSEQ_SOFT_SNAP, 4, 1'b1);
    repeat (20) @(posedge clk);
    if (snap_records.size() != 4) fail("record after a refused stamp");
  endtask

  // Guard snapshots into a slot, with and without the ring
  task automatic scenario_snap_guard();
    image_words_t words;
    logic [BlockW-1:0] block;
    int unsigned reads_before;
    setup_snapshots();
    random_channel(5);
    block = current_block() + 1;
    rcfg_send(RSEQ_GUARD_SNAP, 5, 3, 1'b1, block, 1'b0);
    wait_done(1);
    check_done(0, RSEQ_GUARD_SNAP, 5, 1'b0);
    repeat (4) @(posedge clk);
    words = expected_image(5, block);
    check_snap_record(0, expected_record(5, 1, 3, block, words), "guard snapshot");
    // No stamp for a guard snapshot, and no record without the ring
    reads_before = read_log.size();
    random_channel(6);
    rcfg_send(RSEQ_GUARD_SNAP, 6, 7, 1'b0, block + 3, 1'b1);
    wait_done(2);
    check_done(1, RSEQ_GUARD_SNAP, 6, 1'b0);
    repeat (20) @(posedge clk);
    if (snap_records.size() != 1) fail("guard snapshot without the ring made a record");
    if (read_log.size() != reads_before + 1) fail("guard snapshot did not read the context once");
  endtask

  // Rollback from a guard slot: propagation from the commit's block to b + 1
  task automatic scenario_rollback();
    image_words_t words[2];
    logic [BlockW-1:0] block[2];
    int unsigned releases_before;
    int unsigned own_next;
    setup_snapshots();
    for (int k = 0; k < 2; k++) begin
      random_channel(2 + k);
      block[k] = current_block() + 1;
      rcfg_send(RSEQ_GUARD_SNAP, 2 + k, 4 + k, 1'b0, block[k], 1'b0);
      wait_done(k + 1);
      words[k] = expected_image(2 + k, block[k]);
    end
    for (int k = 0; k < 2; k++) begin
      // The channel ran on: new context and next epoch
      random_channel(2 + k);
      own_next = chan_next[2+k];
      seek_log.delete();
      releases_before = releases;
      writes = 0;
      rcfg_send(RSEQ_ROLLBACK, 2 + k, 4 + k, 1'b0, block[k] + 37 + 1000 * k, 1'(k));
      wait_done(3 + k);
      check_done(2 + k, RSEQ_ROLLBACK, 2 + k, 1'b0);
      check_propagation(words[k], block[k] + 37 + 1000 * k, 1'(k), "rollback");
      if (writes != 1 || written_start !== 1'b0) fail("rollback context write");
      if (written_state.next_epoch !== own_next) fail("rollback changed the next epoch");
      if (init_full !== 1'b1) fail("rollback loop init not full");
      for (int word = 0; word < LoopImageWords; word++) begin
        if (init_image[32*word+:32] !== words[k][12+word]) fail("rollback loop image differs");
      end
      if (releases != releases_before) fail("rollback released the channel");
    end
  endtask

  // Restores with and without a loop image
  task automatic write_loop_image(input logic full, input loop_image_t image);
    reg_write(SlotPage + 20'h2c, 32'(full));
    for (int word = 0; word < LoopImageWords; word++) begin
      reg_write(SlotPage + 20'h30 + 20'(4 * word), image[32*word+:32]);
    end
  endtask

  task automatic scenario_restore_full();
    loop_image_t image;
    logic [31:0] value;
    setup_snapshots();
    for (int word = 0; word < LoopImageWords; word++) image[32*word+:32] = $urandom;
    write_loop_image(1'b1, image);
    reg_read(SlotPage + 20'h2c, value);
    if (value !== 32'h1) fail("restore slot word 11 reads back wrong");
    reg_write(SlotPage + 20'h2c, 32'hffff_ffff);
    reg_read(SlotPage + 20'h2c, value);
    if (value !== 32'h1) fail("unlisted bits of word 11 do not read zero");
    reg_read(SlotPage + 20'h7c, value);
    if (value !== image[32*19+:32]) fail("restore slot word 31 reads back wrong");
    start_and_check(1, 1'b1, $urandom_range(4_000_000, 1));
    if (init_full !== 1'b1 || init_image !== image) fail("restore did not load the loop image");
    write_loop_image(1'b0, image);
    start_and_check(2, 1'b1, $urandom_range(4_000_000, 1));
    if (init_full !== 1'b0) fail("restore without a loop image loaded one");
    // A snapshot record written unchanged into the restore slot puts the
    // tracking channel back on that state at the restore's own block
    random_channel(1);
    ctx_status[1].bank = 1'b0;
    rcfg_send(RSEQ_SOFT_SNAP, 1, 0, 1'b0, '0, 1'b0);
    wait_done(1);
    repeat (4) @(posedge clk);
    if (snap_records.size() != 1) begin
      fail("no snapshot record to restore from");
    end else begin
      image_words_t words;
      int unsigned  own_next;
      for (int word = 0; word < 32; word++) begin
        words[word] = snap_records[0][1+word/4][32*(word%4)+:32];
        reg_write(SlotPage + 20'(4 * word), words[word]);
      end
      run_ticks(3 * TicksPerMs);
      own_next = chan_next[1] + 3;
      chan_next[1] = own_next;
      seek_log.delete();
      request(1, 1'b1, value);
      if (value[1]) fail("restore from a snapshot record failed");
      check_propagation(words, stamp_block_q, 1'b0, "restore from a record");
      if (written_state.next_epoch !== own_next) fail("restore changed the next epoch");
      if (init_full !== 1'b1) fail("restore from a record did not load the loop image");
      for (int word = 0; word < LoopImageWords; word++) begin
        if (init_image[32*word+:32] !== words[12+word]) fail("restored loop image differs");
      end
    end
  endtask

  // Handover start followed by its source 2 record
  task automatic scenario_handover();
    image_words_t words, started;
    logic [TickW-1:0] t_src;
    int unsigned chan;
    int unsigned releases_before;
    setup_snapshots();
    chan = 40;
    for (int word = 0; word < LoopImageWords; word++) loop_img[chan][32*word+:32] = $urandom;
    ctx_status[chan] = '{state: 2'd0, bank: 1'b0, pending: 1'b0, guard_open: 1'b0};
    t_src = wr_tick - 48'd300_000;
    words = '{default: 32'h0};
    words[0] = t_src[31:0];
    words[1] = 32'(t_src[47:32]);
    words[4] = $urandom_range(2045, 0) >> 1;
    words[5] = 32'h8000_0000;
    words[6] = $urandom;
    words[8] = $urandom;
    words[9] = 32'h0010_0000 + $urandom_range(4000, 0);
    seek_log.delete();
    releases_before = releases;
    handover.req       <= 1'b1;
    handover.chan      <= ChanW'(chan);
    handover.src_tick  <= t_src;
    handover.chip      <= words[4][ChipW-1:0];
    handover.code_frac <= words[5];
    handover.period    <= words[6];
    handover.words     <= '{car_fw: words[8], code_fw: words[9]};
    do @(posedge clk); while (!handover.ack);
    handover.req <= 1'b0;
    while (ho_dones == 0) @(posedge clk);
    if (ho_err_seen) fail($sformatf("handover failed, cause %0d", ho_cause_seen));
    check_propagation(words, stamp_block_q, 1'b1, "handover");
    if (written_start !== 1'b1) fail("handover did not start the channel");
    if (init_full !== 1'b0) fail("handover loop init full");
    if (releases != releases_before + 1) fail("handover did not release once");
    if (release_cycle >= snap_offer_cycle) fail("record offered before the release");
    repeat (4) @(posedge clk);
    started = expected_image(chan, stamp_block_q);
    check_snap_record(0, expected_record(chan, 2, 0, stamp_block_q, started), "handover record");
    if (seek_log.size() != 2 || seek_log[1].bank !== 1'b1) fail("prompt seek of the handover");
  endtask

  // A record that the DMA refuses is dropped, and the next one goes out
  task automatic scenario_snap_drop();
    setup_snapshots();
    random_channel(3);
    snap_refuse = 1'b1;
    rcfg_send(RSEQ_SOFT_SNAP, 3, 0, 1'b0, '0, 1'b0);
    rcfg_send(RSEQ_GUARD_SNAP, 4, 1, 1'b1, current_block() + 1, 1'b0);
    wait_done(2);
    snap_refuse = 1'b0;
    check_done(0, RSEQ_SOFT_SNAP, 3, 1'b0);
    check_done(1, RSEQ_GUARD_SNAP, 4, 1'b0);
    if (snap_drops != 2 || snap_records.size() != 0) fail("refused records not dropped");
    rcfg_send(RSEQ_SOFT_SNAP, 3, 0, 1'b0, '0, 1'b0);
    wait_done(3);
    repeat (4) @(posedge clk);
    check_snap_record(0, expected_record(3, 0, 0, stamp_block_q, expected_image(3, stamp_block_q)),
                      "snapshot after a drop");
  endtask

  // A rollback overtakes the snapshots that wait, and a cancel drops a
  // waiting guard snapshot and nothing else
  task automatic scenario_queue();
    logic [BlockW-1:0] block;
    int unsigned order[$];
    setup_snapshots();
    for (int chan = 1; chan <= 6; chan++) random_channel(chan);
    block = current_block() + 1;
    rcfg_send(RSEQ_GUARD_SNAP, 6, 2, 1'b0, block, 1'b0);
    wait_done(1);
    read_hold = 1'b1;
    rcfg_send(RSEQ_SOFT_SNAP, 1, 0, 1'b0, '0, 1'b0);
    repeat (30) @(posedge clk);
    rcfg_send(RSEQ_SOFT_SNAP, 2, 0, 1'b0, '0, 1'b0);
    rcfg_send(RSEQ_GUARD_SNAP, 3, 0, 1'b1, block + 2, 1'b0);
    rcfg_send(RSEQ_GUARD_SNAP, 5, 1, 1'b1, block + 2, 1'b0);
    rcfg_send(RSEQ_SOFT_SNAP, 4, 0, 1'b0, '0, 1'b0);
    rcfg_send(RSEQ_ROLLBACK, 6, 2, 1'b0, block + 9, 1'b1);
    // Cancel the guard snapshot of channel 3 while it waits
    rcfg.cancel      <= 1'b1;
    rcfg.cancel_chan <= 7'd3;
    @(posedge clk);
    rcfg.cancel <= 1'b0;
    repeat (50) @(posedge clk);
    if (done_log.size() != 1) fail("a request finished while the first was held");
    read_hold = 1'b0;
    wait_done(6);
    repeat (100) @(posedge clk);
    check_done(1, RSEQ_SOFT_SNAP, 1, 1'b0);
    check_done(2, RSEQ_ROLLBACK, 6, 1'b0);
    check_done(3, RSEQ_SOFT_SNAP, 2, 1'b0);
    check_done(4, RSEQ_GUARD_SNAP, 5, 1'b0);
    check_done(5, RSEQ_SOFT_SNAP, 4, 1'b0);
    if (done_log.size() != 6) fail("the cancelled guard snapshot was served");
    foreach (read_log[k])
      if (read_log[k] == 3) fail("the cancelled guard snapshot read the context");
    for (int k = 0; k < snap_records.size(); k++) order.push_back(snap_records[k][0][14:8]);
    if (order.size() != 4 || order[0] != 1 || order[1] != 2 || order[2] != 5 || order[3] != 4)
      fail($sformatf("records in channel order %p, expected 1 2 5 4", order));
  endtask

  // Core resets with a request in service and a record on its way
  task automatic scenario_seq_reset();
    logic [31:0] value;
    int unsigned dones;
    setup_snapshots();
    random_channel(3);
    read_hold = 1'b1;
    rcfg_send(RSEQ_SOFT_SNAP, 3, 0, 1'b0, '0, 1'b0);
    rcfg_send(RSEQ_SOFT_SNAP, 4, 0, 1'b0, '0, 1'b0);
    repeat (40) @(posedge clk);
    rst_n <= 1'b0;
    read_hold = 1'b0;
    repeat (3) @(posedge clk);
    reset_models();
    rst_n <= 1'b1;
    @(posedge clk);
    reg_read(GridPage + 20'h44, value);
    if (value[0]) fail("SEQ_STATUS busy after reset");
    repeat (2000) @(posedge clk);
    if (done_log.size() != 0) fail("a request abandoned by the reset finished");
    // Reset while the record streams
    setup_snapshots();
    rcfg_send(RSEQ_SOFT_SNAP, 3, 0, 1'b0, '0, 1'b0);
    while (!snap_rec.beat_valid) @(posedge clk);
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_models();
    snap_records.delete();
    dones = done_log.size();
    rst_n <= 1'b1;
    @(posedge clk);
    reg_read(SlotPage + 20'h00, value);
    if (value != 0) fail("restore slot not cleared by reset");
    // The sequencer serves again
    setup_snapshots();
    random_channel(5);
    rcfg_send(RSEQ_SOFT_SNAP, 5, 0, 1'b0, '0, 1'b0);
    wait_done(dones + 1);
    check_done(dones, RSEQ_SOFT_SNAP, 5, 1'b0);
    repeat (4) @(posedge clk);
    check_snap_record(0, expected_record(5, 0, 0, stamp_block_q, expected_image(5, stamp_block_q)),
                      "snapshot after reset");
    if (snap_records.size() != 1) fail("partial record kept after reset");
  endtask

  // Time lost while snapshots are in service and waiting
  task automatic scenario_seq_time_lost();
    random_channel(3);
    random_channel(4);
    read_hold = 1'b1;
    rcfg_send(RSEQ_SOFT_SNAP, 3, 0, 1'b0, '0, 1'b0);
    repeat (30) @(posedge clk);
    lose_time = 1'b1;
    @(posedge clk);
    lose_time = 1'b0;
    repeat (10) @(posedge clk);
    read_hold = 1'b0;
    wait_done(1);
    check_done(0, RSEQ_SOFT_SNAP, 3, 1'b1);
    // The next request is served normally
    rcfg_send(RSEQ_SOFT_SNAP, 4, 0, 1'b0, '0, 1'b0);
    wait_done(2);
    check_done(1, RSEQ_SOFT_SNAP, 4, 1'b0);
    repeat (4) @(posedge clk);
    if (snap_records.size() != 1) begin
      fail($sformatf("%0d records, expected only the one after time lost", snap_records.size()));
    end else begin
      check_snap_record(0, expected_record(4, 0, 0, stamp_block_q, expected_image(4, stamp_block_q)
                        ), "snapshot after time lost");
    end
  endtask

  // A full queue holds off the reconfiguration unit but still takes SEQ_CMD
  task automatic scenario_queue_full();
    logic [31:0] status_word;
    int unsigned order[$];
    setup_snapshots();
    for (int chan = 20; chan <= 30; chan++) random_channel(chan);
    read_hold = 1'b1;
    rcfg_send(RSEQ_SOFT_SNAP, 20, 0, 1'b0, '0, 1'b0);
    repeat (30) @(posedge clk);
    fork
      for (int chan = 21; chan <= 30; chan++) rcfg_send(RSEQ_SOFT_SNAP, chan, 0, 1'b0, '0, 1'b0);
    join_none
    repeat (300) @(posedge clk);
    if (!rcfg.req) fail("the queue took more than it holds");
    // Seven snapshots wait, and the start still finds its place
    write_image(wr_tick - 48'd5_000, 64'h0, 14'd100, 32'h0, 32'd7, 7'd0, 32'h0, 32'h0010_0000);
    reg_write(GridPage + 20'h40, 32'd40);
    read_hold = 1'b0;
    wait_done(11);
    do reg_read(GridPage + 20'h44, status_word); while (status_word[0]);
    if (status_word[1])
      fail($sformatf("start behind a full queue failed, cause %0d", status_word[4:2]));
    for (int k = 0; k < 11; k++) check_done(k, RSEQ_SOFT_SNAP, 20 + k, 1'b0);
    repeat (100) @(posedge clk);
    for (int k = 0; k < snap_records.size(); k++) order.push_back(snap_records[k][0][14:8]);
    if (order.size() != 11) fail($sformatf("%0d records, expected 11", order.size()));
    foreach (order[k])
      if (order[k] != 20 + k) fail($sformatf("records in channel order %p", order));
  endtask

  // Watchdog
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;
    wait (cycle >= max_cycles);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $fatal(1, "watchdog");
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "grid";
    if (!$value$plusargs("WORD_CYCLES=%d", word_cycles)) word_cycles = 4;
    if (!$value$plusargs("LATCH_DELAY=%d", latch_delay_max)) latch_delay_max = 1500;
    errors           = 0;
    cycle            = 0;
    dma_stall        = 1'b0;
    dma_refuse       = 1'b0;
    lose_time        = 1'b0;
    stamp_refuse     = 1'b0;
    read_hold        = 1'b0;
    snap_refuse      = 1'b0;
    snap_drops       = 0;
    ho_dones         = 0;
    snap_offer_cycle = 0;
    release_cycle    = 0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      ctx_state[chan]  = '0;
      ctx_words[chan]  = '0;
      ctx_status[chan] = '0;
      loop_img[chan]   = '0;
    end
    writes      = 0;
    releases    = 0;
    inits       = 0;
    reg_bus.req = 1'b0;
    wr_tick     = 48'h0000_7fff_ff00;
    writer_on   = 1'b1;
    rst_n       = 1'b0;
    reset_models();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    // An access in the first cycle after reset
    reg_read(GridPage + 20'h04, status_word_g);
    if (status_word_g != Period1k) fail("EPOCH_PERIOD reset value");
    reg_write(GridPage + 20'h04, 32'd40_919, 1'b1);
    reg_write(GridPage + 20'h04, 32'd40_920_001, 1'b1);
    reg_write(GridPage + 20'h3c, 32'h0, 1'b1);
    reg_write(SlotPage + 20'h80, 32'h0, 1'b1);
    reg_write(SlotPage + 20'hfc, 32'h0, 1'b1);
    reg_write(GridPage + 20'h14, 32'h0, 1'b1);
    case (test_name)
      "grid":          scenario_grid(30, Period1k, 32'h8000_0001);
      "grid_1hz":      scenario_grid(3, 32'd40_920_000, 32'hdead_beef);
      "halt":          scenario_halt();
      "latch_halt":    scenario_latch_halt();
      "late_start":    scenario_late_start();
      "prop":          scenario_prop();
      "stall_5ms":     scenario_stall(5, 1'b0);
      "stall_long":    scenario_stall(14, 1'b1);
      "refuse":        scenario_refuse();
      "time_lost":     scenario_time_lost();
      "reset":         scenario_reset();
      "snap_soft":     scenario_snap_soft();
      "snap_guard":    scenario_snap_guard();
      "rollback":      scenario_rollback();
      "restore_full":  scenario_restore_full();
      "handover":      scenario_handover();
      "snap_drop":     scenario_snap_drop();
      "queue":         scenario_queue();
      "seq_reset":     scenario_seq_reset();
      "seq_time_lost": scenario_seq_time_lost();
      "queue_full":    scenario_queue_full();
      default:         fail({"unknown test ", test_name});
    endcase
    if (errors == 0) begin
      $display("TEST PASSED: %s, %0d epochs published, cycle %0d", test_name, published, cycle);
    end else begin
      $display("TEST FAILED: %s, %0d errors", test_name, errors);
    end
    $finish;
  end

  // Request release
  // A taken request ends on the falling edge unless the next send began on the same rising edge.
  // Ending it in the task fails under Verilator, which commits a clear and a set of one signal made
  // in one step inside a loop in source order, and loses the next request.
  always @(negedge clk) begin
    if (!sending && rcfg.req) rcfg.req <= 1'b0;
  end

endmodule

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

  // Context, seek and loop init models
  logic        [ BlockW-1:0] stamp_block_q;
  eng_state_t                written_state;
  loop_words_t               written_words;
  logic                      written_start;
  int unsigned               writes;
  int unsigned               releases;
  logic                      stamp_refuse;
  code_state_t               seek_answer;
  logic        [       39:0] seek_advance;
  logic        [  ChipW-1:0] seek_chip;
  logic        [SecIdxW-1:0] seek_sec;
  logic        [PeriodW-1:0] seek_period;
  logic                      seek_bank;
  loop_words_t               init_words;
  int unsigned               inits;

  initial begin
    ctx.stamp_ack = 1'b0;
    ctx.stamp_err = 1'b0;
    ctx.stamp_block = '0;
    ctx.rd_valid = 1'b0;
    ctx.rd_state = '0;
    ctx.rd_words = '0;
    ctx.wr_ack = 1'b0;
    seek.req_ready = 1'b0;
    seek.rsp_valid = 1'b0;
    seek.rsp_err = 1'b0;
    seek.rsp_base = '0;
    init.ack = 1'b0;
  end

  always @(posedge clk) begin
    ctx.stamp_ack <= 1'b0;
    ctx.rd_valid  <= 1'b0;
    ctx.wr_ack    <= 1'b0;
    init.ack      <= 1'b0;
    if (rst_n && ctx.stamp_req && !ctx.stamp_ack && $urandom_range(3, 0) == 0) begin
      ctx.stamp_ack <= 1'b1;
      ctx.stamp_err <= stamp_refuse || (ctx.stamp_kind == STAMP_START && tracking[ctx.stamp_chan]);
      ctx.stamp_block <= BlockW'(wr_tick >> SampleInBlockW) + 1'b1;
      stamp_block_q <= BlockW'(wr_tick >> SampleInBlockW) + 1'b1;
    end
    if (rst_n && ctx.rd_req && !ctx.rd_valid && $urandom_range(7, 0) == 0) begin
      ctx.rd_valid            <= 1'b1;
      ctx.rd_state            <= '0;
      ctx.rd_state.next_epoch <= chan_next[ctx.rd_chan];
    end
    if (rst_n && ctx.wr_req && !ctx.wr_ack && $urandom_range(3, 0) == 0) begin
      ctx.wr_ack <= 1'b1;
      written_state = ctx.wr_state;
      written_words = ctx.wr_words;
      written_start = ctx.wr_start;
      writes++;
      if (ctx.wr_start && !stamp_refuse) begin
        tracking[ctx.wr_chan]     = 1'b1;
        first_sample[ctx.wr_chan] = {stamp_block_q, 9'h0};
        chan_next[ctx.wr_chan]    = ctx.wr_state.next_epoch;
        due_cycle[ctx.wr_chan]    = -1;
      end
    end
    if (rst_n && ctx.release_req) releases++;
    if (rst_n && init.req && !init.ack && $urandom_range(5, 0) == 0) begin
      init.ack <= 1'b1;
      init_words = init.words;
      inits++;
    end
  end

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
      seek_answer  = {$urandom, $urandom, $urandom, $urandom};
      repeat ($urandom_range(300, 1)) @(posedge clk);
      seek.rsp_valid <= 1'b1;
      seek.rsp_base  <= seek_answer;
      seek.rsp_err   <= 1'b0;
      @(posedge clk);
      seek.rsp_valid <= 1'b0;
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
        beat0[15] == 1'b0 && beat0[29:16] == obs.core.chip && beat0[31:30] == 2'b0 &&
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
    errors       = 0;
    cycle        = 0;
    dma_stall    = 1'b0;
    dma_refuse   = 1'b0;
    lose_time    = 1'b0;
    stamp_refuse = 1'b0;
    writes       = 0;
    releases     = 0;
    inits        = 0;
    reg_bus.req  = 1'b0;
    wr_tick      = 48'h0000_7fff_ff00;
    writer_on    = 1'b1;
    rst_n        = 1'b0;
    reset_models();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    // An access in the first cycle after reset
    reg_read(GridPage + 20'h04, status_word_g);
    if (status_word_g != Period1k) fail("EPOCH_PERIOD reset value");
    reg_write(GridPage + 20'h04, 32'd40_919, 1'b1);
    reg_write(GridPage + 20'h04, 32'd40_920_001, 1'b1);
    reg_write(GridPage + 20'h3c, 32'h0, 1'b1);
    reg_write(SlotPage + 20'h2c, 32'h0, 1'b1);
    reg_write(GridPage + 20'h14, 32'h0, 1'b1);
    case (test_name)
      "grid":       scenario_grid(30, Period1k, 32'h8000_0001);
      "grid_1hz":   scenario_grid(3, 32'd40_920_000, 32'hdead_beef);
      "halt":       scenario_halt();
      "latch_halt": scenario_latch_halt();
      "late_start": scenario_late_start();
      "prop":       scenario_prop();
      "stall_5ms":  scenario_stall(5, 1'b0);
      "stall_long": scenario_stall(14, 1'b1);
      "refuse":     scenario_refuse();
      "time_lost":  scenario_time_lost();
      "reset":      scenario_reset();
      default:      fail({"unknown test ", test_name});
    endcase
    if (errors == 0) begin
      $display("TEST PASSED: %s, %0d epochs published, cycle %0d", test_name, published, cycle);
    end else begin
      $display("TEST FAILED: %s, %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule

// Time-shared loop processor for every channel of both engines
//
// Events from the two engines queue in one FIFO each and issue one per cycle
// into a fixed pipeline, where a scoreboard holds an event until its channel's
// previous event has retired. Loop inits and image reads take the same path.
module lfg_loop_proc
  import lfg_pkg::*;
  import lfg_loop_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           lfg_evt_if.loop                    evt0,
           lfg_evt_if.loop                    evt1,
           lfg_loop_upd_if.loop               upd,
           lfg_latch_if.loop                  latch,
           lfg_loop_init_if.loop              init,
           lfg_loop_image_if.loop             image,
           lfg_guard_if.loop                  guard,
           lfg_integ_if.loop                  integ,
           lfg_bank_if.unit                   bank,
           lfg_reg_if.unit                    reg_bus,
    output logic                              lock_lost_valid,
    output logic                  [ChanW-1:0] lock_lost_chan
);

  localparam int unsigned ParkPtrW = $clog2(LatchBufDepth);

  typedef struct packed {
    logic             valid;
    loop_kind_e       kind;
    logic             src;
    logic [ChanW-1:0] chan;
    logic             bank;
  } ctl_t;

  typedef struct packed {
    logic [1:0] order;
    logic       side_enable;
    logic [2:0] window;
  } back_cfg_t;

  // Event FIFOs
  logic                           head_valid [NumEngines];
  evt_kind_e                      head_kind  [NumEngines];
  logic         [      ChanW-1:0] head_chan  [NumEngines];
  logic                           head_bank  [NumEngines];
  logic                           pop        [NumEngines];
  evt_payload_u                   pop_payload[NumEngines];
  logic         [NumChannels-1:0] queued     [NumEngines];
  logic         [            3:0] fifo_count [NumEngines];

  lfg_loop_evt_fifo u_fifo0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (evt0.valid),
      .push_evt   (evt0.evt),
      .head_valid (head_valid[0]),
      .head_kind  (head_kind[0]),
      .head_chan  (head_chan[0]),
      .head_bank  (head_bank[0]),
      .pop        (pop[0]),
      .pop_payload(pop_payload[0]),
      .queued     (queued[0]),
      .count      (fifo_count[0])
  );

  lfg_loop_evt_fifo u_fifo1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (evt1.valid),
      .push_evt   (evt1.evt),
      .head_valid (head_valid[1]),
      .head_kind  (head_kind[1]),
      .head_chan  (head_chan[1]),
      .head_bank  (head_bank[1]),
      .pop        (pop[1]),
      .pop_payload(pop_payload[1]),
      .queued     (queued[1]),
      .count      (fifo_count[1])
  );

  // Scoreboard and issue
  state_b_t                     state_b_next;
  state_b_t                     state_b_write;
  logic                         state_b_write_en;
  state_a_t                     state_a_next;
  logic                         state_a_write_en;
  logic       [NumChannels-1:0] busy_q;
  logic       [NumChannels-1:0] chan_valid_q;
  logic       [NumChannels-1:0] plock_q;
  logic       [NumChannels-1:0] queued_any;
  logic                         init_busy_q;
  logic                         image_busy_q;
  logic                         image_ok;
  logic                         rr_q;
  logic                         init_req_q;
  logic       [      ChanW-1:0] init_chan_q;
  logic                         image_req_q;
  logic       [      ChanW-1:0] image_chan_q;
  logic                         head_ok          [   NumEngines];
  logic                         init_ok;
  ctl_t                         issue;
  ctl_t                         ctl_q            [1:StageRetire];
  logic                         retire_valid;
  loop_kind_e                   retire_kind;
  logic       [      ChanW-1:0] retire_chan;

  assign queued_any   = queued[0] | queued[1];
  assign retire_valid = ctl_q[StageRetire].valid;
  assign retire_kind  = ctl_q[StageRetire].kind;
  assign retire_chan  = ctl_q[StageRetire].chan;

  // The FIFO fill levels are read only by the bound checker
  logic unused_fifo_count;
  assign unused_fifo_count = ^{fifo_count[0], fifo_count[1]};

  function automatic logic chan_flag(input logic [NumChannels-1:0] flags,
                                     input logic [ChanW-1:0] chan);
    return (32'(chan) < NumChannels) ? flags[ChanIdxW'(chan)] : 1'b0;
  endfunction

  // Init and image requests are registered before the scoreboard lookup,
  // because both hold until answered. The answer cycle clears the copy, so a
  // request is not seen again after its ack.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_req_q  <= 1'b0;
      image_req_q <= 1'b0;
    end else begin
      init_req_q  <= init.req && !init.ack;
      image_req_q <= image.req && !image.valid;
    end
  end

  always_ff @(posedge clk) begin
    init_chan_q  <= init.chan;
    image_chan_q <= image.chan;
  end

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      head_ok[e] = head_valid[e] && !chan_flag(busy_q, head_chan[e]);
    end
    init_ok = init_req_q && !init_busy_q && (32'(init_chan_q) < NumChannels) &&
        !chan_flag(busy_q, init_chan_q) && !chan_flag(queued_any, init_chan_q);
    image_ok = image_req_q && !image_busy_q && (32'(image_chan_q) < NumChannels) &&
        !chan_flag(busy_q, image_chan_q) && !chan_flag(queued_any, image_chan_q);

    issue = '0;
    pop[0] = 1'b0;
    pop[1] = 1'b0;
    if (init_ok) begin
      issue = '{valid: 1'b1, kind: LOOP_INIT, src: 1'b0, chan: init_chan_q, bank: 1'b0};
    end else if (image_ok) begin
      issue = '{valid: 1'b1, kind: LOOP_IMAGE, src: 1'b0, chan: image_chan_q, bank: 1'b0};
    end else if (head_ok[rr_q] || head_ok[!rr_q]) begin
      issue.valid = 1'b1;
      issue.src = head_ok[rr_q] ? rr_q : !rr_q;
      issue.kind = (head_kind[issue.src] == EVT_LATCH) ? LOOP_LATCH : LOOP_DUMP;
      issue.chan = head_chan[issue.src];
      issue.bank = head_bank[issue.src];
      pop[issue.src] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      chan_valid_q <= '0;
      plock_q <= '0;
      init_busy_q <= 1'b0;
      image_busy_q <= 1'b0;
      rr_q <= 1'b0;
      for (int s = 1; s <= StageRetire; s++) begin
        ctl_q[s] <= '0;
      end
    end else begin
      ctl_q[1] <= issue;
      for (int s = 2; s <= StageRetire; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
      if (issue.valid && (issue.kind == LOOP_DUMP || issue.kind == LOOP_LATCH)) begin
        rr_q <= !issue.src;
      end
      if (issue.valid && issue.kind == LOOP_IMAGE) begin
        image_busy_q <= 1'b1;
      end
      if (retire_valid && retire_kind == LOOP_IMAGE) begin
        image_busy_q <= 1'b0;
      end
      if (issue.valid && issue.kind == LOOP_INIT) begin
        init_busy_q <= 1'b1;
      end
      if (retire_valid && retire_kind == LOOP_INIT) begin
        init_busy_q <= 1'b0;
        chan_valid_q[ChanIdxW'(retire_chan)] <= 1'b1;
      end
      if (retire_valid) begin
        busy_q[ChanIdxW'(retire_chan)] <= 1'b0;
      end
      if (issue.valid) begin
        busy_q[ChanIdxW'(issue.chan)] <= 1'b1;
      end
      if (state_b_write_en) begin
        plock_q[ChanIdxW'(retire_chan)] <= state_b_write.plock;
      end
    end
  end

  // Bit sync per channel for the integration query, as the front state holds
  // it. The query comes at arming, when the channel has no event in flight,
  // and holds its channel for several cycles until the ack, so the channel
  // and the lookup are each registered.
  logic [NumChannels-1:0]      bs_found_q;
  logic [NumChannels-1:0][4:0] bs_phase_q;
  logic [      ChanW-1:0]      integ_chan_q;
  logic                        integ_bs_found_q;
  logic [            4:0]      integ_bs_phase_q;

  always_ff @(posedge clk) begin
    logic [2**ChanW-1:0][4:0] padded;
    padded = '0;
    padded[NumChannels-1:0] = bs_phase_q;
    integ_chan_q <= integ.chan;
    integ_bs_found_q <= chan_flag(bs_found_q, integ_chan_q);
    integ_bs_phase_q <= padded[integ_chan_q];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bs_found_q <= '0;
      bs_phase_q <= '0;
    end else if (state_a_write_en) begin
      bs_found_q[ChanIdxW'(ctl_q[StageStateAWrite].chan)] <= state_a_next.bs_found;
      bs_phase_q[ChanIdxW'(ctl_q[StageStateAWrite].chan)] <= state_a_next.bs_phase;
    end
  end

  // Configuration banks
  cfg_a_t cfg_a;
  cfg_b_t cfg_b_read;
  cfg_b_t cfg_b;

  lfg_loop_cfg u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_bus       (reg_bus),
      .bank          (bank),
      .chan_active   (busy_q | queued_any),
      .pipe_a_req    (ctl_q[1].valid),
      .pipe_a_bank   (ctl_q[1].bank),
      .pipe_a_chan   (ChanIdxW'(ctl_q[1].chan)),
      .cfg_a         (cfg_a),
      .pipe_b_req    (ctl_q[StageBack-2].valid),
      .pipe_b_bank   (ctl_q[StageBack-2].bank),
      .pipe_b_chan   (ChanIdxW'(ctl_q[StageBack-2].chan)),
      .cfg_b         (cfg_b_read),
      .integ         (integ),
      .integ_bs_found(integ_bs_found_q),
      .integ_bs_phase(integ_bs_phase_q)
  );

  // The bank RAM answers late in the cycle and the filters begin with a
  // multiply, so the filter bank is read a cycle early and registered
  always_ff @(posedge clk) begin
    cfg_b <= cfg_b_read;
  end

  // Front state RAM
  state_a_t                    state_a_raw;
  logic                        state_a_valid;
  logic         [LenCodeW-1:0] front_len_code;
  logic                        front_plock;
  ctl_t                        front_ctl;
  evt_payload_u                front_payload;

  assign front_ctl = ctl_q[StageFront];

  // The payload is chosen by source a cycle ahead of the front
  logic unused_front_src;
  assign unused_front_src = front_ctl.src;

  // The scoreboard keeps the channel's own init and dumps out of the
  // pipeline, so its flags can be looked up a cycle before the front
  always_ff @(posedge clk) begin
    front_payload <= ctl_q[1].src ? pop_payload[1] : pop_payload[0];
    state_a_valid <= chan_flag(chan_valid_q, ctl_q[1].chan);
    front_plock   <= chan_flag(plock_q, ctl_q[1].chan);
  end
  assign state_a_write_en = ctl_q[StageStateAWrite].valid &&
      (ctl_q[StageStateAWrite].kind inside {LOOP_DUMP, LOOP_INIT});

  lfg_ram_2p #(
      .DEPTH(NumChannels),
      .WIDTH($bits(state_a_t))
  ) u_state_a (
      .clk    (clk),
      .rd_en  (ctl_q[1].valid),
      .rd_addr(ChanIdxW'(ctl_q[1].chan)),
      .rd_data(state_a_raw),
      .wr_en  (state_a_write_en),
      .wr_addr(ChanIdxW'(ctl_q[StageStateAWrite].chan)),
      .wr_data(state_a_next)
  );

  // Front: dumps summed into integrations
  logic            complete;
  logic            boundary;
  logic            fll_ok;
  logic            four_quadrant;
  logic [SumW-1:0] prompt_i;
  logic [SumW-1:0] prompt_q;
  logic [    31:0] cross_prod;
  logic [    31:0] dot_prod;
  logic [    30:0] num;
  logic [    29:0] den;
  logic [    15:0] power;
  logic            side_hit;

  lfg_loop_front u_front (
      .clk          (clk),
      .kind         (front_ctl.kind),
      .bank         (front_ctl.bank),
      .dump         (front_payload.dump),
      .state_raw    (state_a_raw),
      .state_valid  (state_a_valid),
      .cfg          (cfg_a),
      .plock        (front_plock),
      .load_full    (init.full),
      .load_image   (init.image),
      .state_next   (state_a_next),
      .len_code     (front_len_code),
      .complete     (complete),
      .boundary     (boundary),
      .fll_ok       (fll_ok),
      .four_quadrant(four_quadrant),
      .prompt_i     (prompt_i),
      .prompt_q     (prompt_q),
      .cross_prod   (cross_prod),
      .dot_prod     (dot_prod),
      .num          (num),
      .den          (den),
      .power        (power),
      .side_hit     (side_hit)
  );

  // Discriminators from two CORDICs and a reciprocal. The filter terms take
  // their own copies of the angles, kept only where the loop order and a
  // complete integration use them.
  logic [     1:0]           front_order;
  logic [     2:0]           keep_phase;
  logic [     1:0]           keep_freq;
  logic [ErrW-1:0]           phase_angle;
  logic [     2:0][ErrW-1:0] phase_terms;
  logic [ErrW-1:0]           freq_angle;
  logic [     1:0][ErrW-1:0] freq_terms;
  logic [ErrW-1:0]           code_disc;
  logic [ErrW-1:0]           code_disc_back;

  lfg_loop_delay #(
      .WIDTH(2),
      .DEPTH(StageFrontOut - StageFront)
  ) u_order_delay (
      .clk(clk),
      .d  (cfg_a.loop.order),
      .q  (front_order)
  );

  assign keep_phase = {
    complete && (front_order == 2'd3), complete && (front_order >= 2'd2), complete
  };
  assign keep_freq = {complete && (front_order == 2'd3), complete};

  lfg_loop_cordic #(
      .Uses(3)
  ) u_cordic_phase (
      .clk          (clk),
      .x            (prompt_i),
      .y            (prompt_q),
      .four_quadrant(four_quadrant),
      .keep         (keep_phase),
      .angle        (phase_angle),
      .kept_angle   (phase_terms)
  );

  lfg_loop_cordic #(
      .Uses(2)
  ) u_cordic_freq (
      .clk          (clk),
      .x            (dot_prod),
      .y            (cross_prod),
      .four_quadrant(four_quadrant),
      .keep         (keep_freq),
      .angle        (freq_angle),
      .kept_angle   (freq_terms)
  );

  // The frequency error reaches the filters only through its kept copies
  logic unused_freq_angle;
  assign unused_freq_angle = ^freq_angle;

  lfg_loop_recip u_recip (
      .clk (clk),
      .num (num),
      .den (den),
      .disc(code_disc)
  );

  lfg_loop_delay #(
      .WIDTH(ErrW),
      .DEPTH(StageBack - StageFrontOut - RecipLatency)
  ) u_code_delay (
      .clk(clk),
      .d  (code_disc),
      .q  (code_disc_back)
  );

  // Flags and configuration carried to the back stages
  typedef struct packed {
    logic        complete;
    logic        boundary;
    logic        fll_ok;
    logic [15:0] power;
    logic        side_hit;
  } front_flags_t;

  front_flags_t front_flags;
  front_flags_t back_flags;
  back_cfg_t    front_cfg;
  back_cfg_t    back_cfg;

  assign front_flags = '{
          complete: complete,
          boundary: boundary,
          fll_ok: fll_ok,
          power: power,
          side_hit: side_hit
      };
  assign front_cfg = '{
          order: cfg_a.loop.order,
          side_enable: cfg_a.loop.sp_en,
          window: cfg_a.cn0_win
      };

  lfg_loop_delay #(
      .WIDTH($bits(front_flags_t)),
      .DEPTH(CordicLatency)
  ) u_flag_delay (
      .clk(clk),
      .d  (front_flags),
      .q  (back_flags)
  );

  lfg_loop_delay #(
      .WIDTH($bits(back_cfg_t)),
      .DEPTH(StageBack - StageFront)
  ) u_cfg_delay (
      .clk(clk),
      .d  (front_cfg),
      .q  (back_cfg)
  );

  // Rate change of a switch dump, carried to the filters
  rate_change_e       rate_front;
  rate_change_e       rate_back;
  logic         [1:0] rate_back_bits;

  always_comb begin
    rate_front = RATE_SAME;
    if (front_ctl.kind == LOOP_DUMP && front_payload.dump.sw &&
        (front_payload.dump.rate inside {RATE_UP, RATE_DOWN})) begin
      rate_front = front_payload.dump.rate;
    end
  end

  lfg_loop_delay #(
      .WIDTH($bits(rate_change_e)),
      .DEPTH(StageBack - StageFront)
  ) u_rate_delay (
      .clk(clk),
      .d  (rate_front),
      .q  (rate_back_bits)
  );

  assign rate_back = rate_change_e'(rate_back_bits);

  // Sample width of a dump, carried to the C/N0 restart
  logic two_bit_back;

  lfg_loop_delay #(
      .WIDTH(1),
      .DEPTH(StageBack - StageFront)
  ) u_width_delay (
      .clk(clk),
      .d  ((front_ctl.kind == LOOP_DUMP) && front_payload.dump.two_bit),
      .q  (two_bit_back)
  );

  // Length code of a dump, carried to the C/N0 restart
  logic [LenCodeW-1:0] len_code_back;

  lfg_loop_delay #(
      .WIDTH(LenCodeW),
      .DEPTH(StageBack - StageFront - 1)
  ) u_length_delay (
      .clk(clk),
      .d  (front_len_code),
      .q  (len_code_back)
  );

  // Loop state RAM
  state_b_t state_b_raw;
  state_b_t state_b;

  assign state_b = chan_flag(chan_valid_q, ctl_q[StageBack].chan) ? state_b_raw : '0;

  lfg_ram_2p #(
      .DEPTH(NumChannels),
      .WIDTH($bits(state_b_t))
  ) u_state_b (
      .clk    (clk),
      .rd_en  (ctl_q[StageBack-1].valid),
      .rd_addr(ChanIdxW'(ctl_q[StageBack-1].chan)),
      .rd_data(state_b_raw),
      .wr_en  (state_b_write_en),
      .wr_addr(ChanIdxW'(retire_chan)),
      .wr_data(state_b_write)
  );

  // Back: filters, lock and C/N0, then the loop state write. The event retires
  // 56 cycles after it issued.
  logic    [IntegW-1:0] freq_next;
  logic    [IntegW-1:0] rate_next;
  logic    [IntegW-1:0] code_next;
  logic    [ FreqW-1:0] car_fw;
  logic    [ FreqW-1:0] code_fw;
  logic    [ FreqW-1:0] base_next;
  status_t              status_next;
  logic                 status_lock_lost;
  logic                 retire_complete;
  logic                 retire_forced;
  logic                 guard_complete;
  logic                 guard_locked;

  lfg_loop_filter u_filter (
      .clk        (clk),
      .complete   (back_flags.complete),
      .order      (back_cfg.order),
      .err_phase  (phase_terms),
      .err_freq   (freq_terms),
      .freq_ok    (back_flags.fll_ok),
      .err_code   (code_disc_back),
      .cfg        (cfg_b.gain),
      .freq       (state_b.freq),
      .rate       (state_b.rate),
      .code       (state_b.code),
      .base       (state_b.base),
      .rate_change(rate_back),
      .last_car   (state_b.last_car),
      .last_code  (state_b.last_code),
      .freq_next  (freq_next),
      .rate_next  (rate_next),
      .code_next  (code_next),
      .car_fw     (car_fw),
      .code_fw    (code_fw),
      .base_next  (base_next),
      .forced     (retire_forced)
  );

  lfg_loop_status u_status (
      .clk           (clk),
      .complete      (back_flags.complete),
      .dump          (ctl_q[StageBack].valid && (ctl_q[StageBack].kind == LOOP_DUMP)),
      .boundary      (back_flags.boundary),
      .two_bit       (two_bit_back),
      .len_code      (len_code_back),
      .err_phase     (phase_angle),
      .power         (back_flags.power),
      .side_hit      (back_flags.side_hit),
      .side_enable   (back_cfg.side_enable),
      .window        (back_cfg.window),
      .cfg           (cfg_b.status),
      .state         (status_of(state_b)),
      .state_next    (status_next),
      .lock_lost     (status_lock_lost),
      .guard_complete(guard_complete),
      .guard_locked  (guard_locked)
  );

  lfg_loop_delay #(
      .WIDTH(1),
      .DEPTH(BackLatency)
  ) u_complete_delay (
      .clk(clk),
      .d  (back_flags.complete),
      .q  (retire_complete)
  );

  // The words of a dump that completed nothing and changed no rate are the
  // last words, so they are always the new last words
  always_comb begin
    state_b_next = '{
        freq: freq_next,
        rate: rate_next,
        code: code_next,
        base: base_next,
        pli: status_next.pli,
        plock: status_next.plock,
        present: status_next.present,
        side: status_next.side,
        sp_cnt: status_next.sp_cnt,
        slips: status_next.slips,
        s2: status_next.s2,
        s4: status_next.s4,
        n: status_next.n,
        cn0: status_next.cn0,
        wid: status_next.wid,
        cn0_wait: status_next.cn0_wait,
        ilen: status_next.ilen,
        last_car: car_fw,
        last_code: code_fw
    };
    state_b_write = state_b_next;
    if (retire_kind == LOOP_INIT) begin
      if (init.full) begin
        state_b_write = image_back(init.image);
      end else begin
        state_b_write = '0;
        state_b_write.freq = {init.words.car_fw, 8'd0};
        state_b_write.code = {init.words.code_fw, 8'd0};
        state_b_write.base = init.words.car_fw;
        state_b_write.pli = PliInit;
      end
      state_b_write.last_car  = init.words.car_fw;
      state_b_write.last_code = init.words.code_fw;
    end
  end

  assign state_b_write_en = retire_valid && (retire_kind inside {LOOP_DUMP, LOOP_INIT});

  // Image read: the front state is taken as the read passes the front and
  // the loop state as it passes the filters
  state_a_t image_front_q;
  state_b_t image_back_q;

  always_ff @(posedge clk) begin
    if (front_ctl.valid && front_ctl.kind == LOOP_IMAGE) begin
      image_front_q <= state_a_valid ? state_a_raw : '0;
    end
    if (ctl_q[StageBack].valid && ctl_q[StageBack].kind == LOOP_IMAGE) begin
      image_back_q <= state_b;
    end
  end

  assign image.valid = retire_valid && (retire_kind == LOOP_IMAGE);
  assign image.image = image_pack(image_front_q, image_back_q);

  // Period of each dump in flight, one entry per channel since the
  // scoreboard keeps one event of a channel in the pipeline
  localparam int unsigned StageGuard = StageRetire - GuardLead;

  logic [PeriodW-1:0] guard_period;

  lfg_ram_2p #(
      .DEPTH(NumChannels),
      .WIDTH(PeriodW)
  ) u_period (
      .clk    (clk),
      .rd_en  (ctl_q[StageGuard-1].valid),
      .rd_addr(ChanIdxW'(ctl_q[StageGuard-1].chan)),
      .rd_data(guard_period),
      .wr_en  (front_ctl.valid && (front_ctl.kind == LOOP_DUMP)),
      .wr_addr(ChanIdxW'(front_ctl.chan)),
      .wr_data(front_payload.dump.period)
  );

  always_comb begin
    guard.valid  = ctl_q[StageGuard].valid && (ctl_q[StageGuard].kind == LOOP_DUMP) && guard_complete;
    guard.chan = ctl_q[StageGuard].chan;
    guard.bank = ctl_q[StageGuard].bank;
    guard.period = guard_period;
    guard.locked = guard_locked;
  end

  // Parked latch events
  latch_park_t                park_in;
  latch_park_t                park_out;
  logic        [ParkPtrW-1:0] park_wr_q;
  logic        [ParkPtrW-1:0] park_rd_q;
  logic                       park_push;
  logic                       park_pop;

  assign park_push = front_ctl.valid && (front_ctl.kind == LOOP_LATCH);
  assign park_pop = ctl_q[StageRetire-1].valid && (ctl_q[StageRetire-1].kind == LOOP_LATCH);
  assign park_in = '{
          core: front_payload.latch.core,
          prompt_i: state_a_valid ? state_a_raw.prompt_i : '0,
          prompt_q: state_a_valid ? state_a_raw.prompt_q : '0,
          pscale: state_a_valid ? state_a_raw.pscale : '0,
          bit_known: (cfg_a.loop.bit_src != BIT_SYNC) || (state_a_valid && state_a_raw.bs_found)
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_wr_q <= '0;
      park_rd_q <= '0;
    end else begin
      if (park_push) park_wr_q <= park_wr_q + 1'b1;
      if (park_pop) park_rd_q <= park_rd_q + 1'b1;
    end
  end

  lfg_ram_2p #(
      .DEPTH(LatchBufDepth),
      .WIDTH($bits(latch_park_t))
  ) u_park (
      .clk    (clk),
      .rd_en  (park_pop),
      .rd_addr(park_rd_q),
      .rd_data(park_out),
      .wr_en  (park_push),
      .wr_addr(park_wr_q),
      .wr_data(park_in)
  );

  // Retire
  always_comb begin
    upd.upd_valid = retire_valid && (retire_kind == LOOP_DUMP) && (retire_complete || retire_forced);
    upd.upd.chan = retire_chan;
    upd.upd.words.car_fw = car_fw;
    upd.upd.words.code_fw = code_fw;
    upd.retire_valid = retire_valid && (retire_kind inside {LOOP_DUMP, LOOP_LATCH});
    upd.retire_chan = retire_chan;

    latch.valid = retire_valid && (retire_kind == LOOP_LATCH);
    latch.obs.chan = retire_chan;
    latch.obs.core = park_out.core;
    latch.obs.prompt_i = park_out.prompt_i;
    latch.obs.prompt_q = park_out.prompt_q;
    latch.obs.pscale = park_out.pscale;
    latch.obs.cn0 = state_b_next.cn0;
    latch.obs.lock = {
      state_b_next.side, park_out.bit_known, state_b_next.present, state_b_next.plock
    };
    latch.obs.slips = state_b_next.slips;

    init.ack = retire_valid && (retire_kind == LOOP_INIT);

    lock_lost_valid = retire_valid && (retire_kind == LOOP_DUMP) && status_lock_lost;
    lock_lost_chan = retire_chan;
  end

endmodule

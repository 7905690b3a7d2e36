// Loop processor replay testbench: every output against the transaction model
//
// The prepare step runs the loop model over one stream of events, inits, register writes and bank flips, and
// writes stimulus.txt, expected.txt and results.txt into the run folder (the line formats are listed in the
// model's loopfiles module). Two engine drivers send the bursts like the scheduler would: at least the given gap
// between bursts of one engine, and a channel's burst only after its earlier events retired. Outputs of different
// channels may come in any order, so the expected lines are queued per channel.
module lfg_tb_loop_replay;
  import lfg_pkg::*;

  localparam int unsigned AckLimit = 64;
  localparam int unsigned RetireLatency = 56;
  localparam int unsigned LatencyLimit = 200;
  localparam int unsigned FlipSettle = 64;
  localparam int unsigned StallLimit = 100000;
  localparam int unsigned ResetCycles = 8;
  localparam logic [ApbAddrW-1:0] LoopCfgOffset = 'h80;

  typedef enum int {
    ITEM_BURST,
    ITEM_INIT,
    ITEM_WRITE,
    ITEM_WRITE_ERR,
    ITEM_READ,
    ITEM_READ_ERR,
    ITEM_FLIP,
    ITEM_FLIP_NOWAIT,
    ITEM_WRITE_PENDING,
    ITEM_IDLE,
    ITEM_RESET,
    ITEM_IMAGE,
    ITEM_INTEG,
    ITEM_LOCK
  } item_kind_e;

  typedef struct {
    item_kind_e  kind;
    int          engine;
    int          chan;
    int          gap;
    int          count;
    evt_t        evt[2];
    int          offset[2];
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strobe;
    loop_words_t words;
    logic        full;
    loop_image_t image;
    logic [31:0] integ[3];
    int          cycles;
    int          prev_control;
    int          prev_chan;
    int          expect_index[2];
  } item_t;

  typedef struct {
    int          item;
    byte         kind;
    logic        lost;
    loop_words_t words;
    obs_t        obs;
    longint      sent;
    logic        locked;
    logic        bank;
    logic [31:0] period;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1.111 clk = ~clk;

  lfg_evt_if evt0 ();
  lfg_evt_if evt1 ();
  lfg_loop_upd_if upd ();
  lfg_latch_if latch ();
  lfg_loop_init_if init ();
  lfg_loop_image_if image ();
  lfg_guard_if guard ();
  lfg_integ_if integ ();
  lfg_bank_if bank ();
  lfg_reg_if regs ();
  logic lock_lost_valid;
  logic [ChanW-1:0] lock_lost_chan;

  lfg_loop_proc u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .evt0           (evt0.loop),
      .evt1           (evt1.loop),
      .upd            (upd.loop),
      .latch          (latch.loop),
      .init           (init.loop),
      .image          (image.loop),
      .guard          (guard.loop),
      .integ          (integ.loop),
      .bank           (bank.unit),
      .reg_bus        (regs.unit),
      .lock_lost_valid(lock_lost_valid),
      .lock_lost_chan (lock_lost_chan)
  );

  // Power-up contents. With +powerup the bench writes every RAM of the unit through its own ports while
  // the unit is held in reset, and loads each read register from a word so written, because a reset does
  // not clear them. Every front state entry holds an open integration with coherent sums far beyond
  // 2^29 and no period summed yet, and every FIFO word a dump that is not partial, so that a stale read
  // of both looks like a complete integration.
  localparam int unsigned FillAddrW = ChanIdxW + 1;
  localparam int unsigned ParkAddrW = $clog2(lfg_loop_pkg::LatchBufDepth);
  localparam int unsigned FifoAddrW = $clog2(lfg_loop_pkg::EvtFifoDepth);

  bit                                        powerup = 1'b0;
  logic                                      fill_write = 1'b0;
  logic                                      fill_read = 1'b0;
  logic                      [FillAddrW-1:0] fill_addr = '0;
  lfg_loop_pkg::state_a_t                    fill_state_a;
  lfg_loop_pkg::state_b_t                    fill_state_b;
  lfg_loop_pkg::cfg_a_t                      fill_cfg_a;
  lfg_loop_pkg::cfg_b_t                      fill_cfg_b;
  lfg_loop_pkg::latch_park_t                 fill_park;
  evt_payload_u                              fill_payload;
  logic                      [  PeriodW-1:0] fill_period;

  function automatic logic [1023:0] noise();
    logic [1023:0] bits;
    for (int w = 0; w < 32; w++) bits[32*w+:32] = $urandom();
    return bits;
  endfunction

  task automatic powerup_fill();
    force u_dut.u_state_a.wr_en = fill_write;
    force u_dut.u_state_a.wr_addr = fill_addr[ChanIdxW-1:0];
    force u_dut.u_state_a.wr_data = fill_state_a;
    force u_dut.u_state_a.rd_en = fill_read;
    force u_dut.u_state_a.rd_addr = fill_addr[ChanIdxW-1:0];
    force u_dut.u_state_b.wr_en = fill_write;
    force u_dut.u_state_b.wr_addr = fill_addr[ChanIdxW-1:0];
    force u_dut.u_state_b.wr_data = fill_state_b;
    force u_dut.u_state_b.rd_en = fill_read;
    force u_dut.u_state_b.rd_addr = fill_addr[ChanIdxW-1:0];
    force u_dut.u_period.wr_en = fill_write;
    force u_dut.u_period.wr_addr = fill_addr[ChanIdxW-1:0];
    force u_dut.u_period.wr_data = fill_period;
    force u_dut.u_period.rd_en = fill_read;
    force u_dut.u_period.rd_addr = fill_addr[ChanIdxW-1:0];
    force u_dut.u_park.wr_en = fill_write;
    force u_dut.u_park.wr_addr = fill_addr[ParkAddrW-1:0];
    force u_dut.u_park.wr_data = fill_park;
    force u_dut.u_park.rd_en = fill_read;
    force u_dut.u_park.rd_addr = fill_addr[ParkAddrW-1:0];
    force u_dut.u_fifo0.u_payload.wr_en = fill_write;
    force u_dut.u_fifo0.u_payload.wr_addr = fill_addr[FifoAddrW-1:0];
    force u_dut.u_fifo0.u_payload.wr_data = fill_payload;
    force u_dut.u_fifo0.u_payload.rd_en = fill_read;
    force u_dut.u_fifo0.u_payload.rd_addr = fill_addr[FifoAddrW-1:0];
    force u_dut.u_fifo1.u_payload.wr_en = fill_write;
    force u_dut.u_fifo1.u_payload.wr_addr = fill_addr[FifoAddrW-1:0];
    force u_dut.u_fifo1.u_payload.wr_data = fill_payload;
    force u_dut.u_fifo1.u_payload.rd_en = fill_read;
    force u_dut.u_fifo1.u_payload.rd_addr = fill_addr[FifoAddrW-1:0];
    force u_dut.u_cfg.u_bank_a.wr_en = fill_write;
    force u_dut.u_cfg.u_bank_a.wr_addr = fill_addr[ChanIdxW:0];
    force u_dut.u_cfg.u_bank_a.wr_data = fill_cfg_a;
    force u_dut.u_cfg.u_bank_a.rd_en = fill_read;
    force u_dut.u_cfg.u_bank_a.rd_addr = fill_addr[ChanIdxW:0];
    force u_dut.u_cfg.u_bank_b.wr_en = fill_write;
    force u_dut.u_cfg.u_bank_b.wr_addr = fill_addr[ChanIdxW:0];
    force u_dut.u_cfg.u_bank_b.wr_data = fill_cfg_b;
    force u_dut.u_cfg.u_bank_b.rd_en = fill_read;
    force u_dut.u_cfg.u_bank_b.rd_addr = fill_addr[ChanIdxW:0];

    // Garbage in every word
    fill_write <= 1'b1;
    for (int addr = 0; addr < 2 ** FillAddrW; addr++) begin
      lfg_loop_pkg::state_a_t state_a;
      evt_payload_u payload;
      state_a = $bits(state_a)'(noise());
      for (int k = 0; k < NumSums; k++) begin
        state_a.acc[k] = 32'h2400_0000 | ($urandom() & 32'h1fff_ffff);
        if (k % 2 == 1) state_a.acc[k] = -state_a.acc[k];
      end
      state_a.acc_ok = 1'b1;
      state_a.cnt = '0;
      fill_addr <= FillAddrW'(addr);
      fill_state_a <= state_a;
      fill_state_b <= $bits(fill_state_b)'(noise());
      fill_cfg_a <= $bits(fill_cfg_a)'(noise());
      fill_cfg_b <= $bits(fill_cfg_b)'(noise());
      fill_park <= $bits(fill_park)'(noise());
      fill_period <= $urandom();
      payload = $bits(payload)'(noise());
      payload.dump.partial = 1'b0;
      fill_payload <= payload;
      @(posedge clk);
    end
    fill_write <= 1'b0;

    // Read registers from channel 0's entry and FIFO word 0
    fill_addr  <= '0;
    fill_read  <= 1'b1;
    @(posedge clk);
    fill_read <= 1'b0;
    @(posedge clk);

    release u_dut.u_state_a.wr_en;
    release u_dut.u_state_a.wr_addr;
    release u_dut.u_state_a.wr_data;
    release u_dut.u_state_a.rd_en;
    release u_dut.u_state_a.rd_addr;
    release u_dut.u_state_b.wr_en;
    release u_dut.u_state_b.wr_addr;
    release u_dut.u_state_b.wr_data;
    release u_dut.u_state_b.rd_en;
    release u_dut.u_state_b.rd_addr;
    release u_dut.u_period.wr_en;
    release u_dut.u_period.wr_addr;
    release u_dut.u_period.wr_data;
    release u_dut.u_period.rd_en;
    release u_dut.u_period.rd_addr;
    release u_dut.u_park.wr_en;
    release u_dut.u_park.wr_addr;
    release u_dut.u_park.wr_data;
    release u_dut.u_park.rd_en;
    release u_dut.u_park.rd_addr;
    release u_dut.u_fifo0.u_payload.wr_en;
    release u_dut.u_fifo0.u_payload.wr_addr;
    release u_dut.u_fifo0.u_payload.wr_data;
    release u_dut.u_fifo0.u_payload.rd_en;
    release u_dut.u_fifo0.u_payload.rd_addr;
    release u_dut.u_fifo1.u_payload.wr_en;
    release u_dut.u_fifo1.u_payload.wr_addr;
    release u_dut.u_fifo1.u_payload.wr_data;
    release u_dut.u_fifo1.u_payload.rd_en;
    release u_dut.u_fifo1.u_payload.rd_addr;
    release u_dut.u_cfg.u_bank_a.wr_en;
    release u_dut.u_cfg.u_bank_a.wr_addr;
    release u_dut.u_cfg.u_bank_a.wr_data;
    release u_dut.u_cfg.u_bank_a.rd_en;
    release u_dut.u_cfg.u_bank_a.rd_addr;
    release u_dut.u_cfg.u_bank_b.wr_en;
    release u_dut.u_cfg.u_bank_b.wr_addr;
    release u_dut.u_cfg.u_bank_b.wr_data;
    release u_dut.u_cfg.u_bank_b.rd_en;
    release u_dut.u_cfg.u_bank_b.rd_addr;
  endtask

  // Engine event drivers
  logic evt_valid[2];
  evt_t evt_data [2];

  assign evt0.valid = evt_valid[0];
  assign evt0.evt   = evt_data[0];
  assign evt1.valid = evt_valid[1];
  assign evt1.evt   = evt_data[1];

  item_t items[$];
  bit done[$];
  bit started[$];
  int retired[$];
  expect_t expects[$];
  int chan_queue[NumChannels][$];
  longint last_retire[NumChannels];
  int first_not_done = 0;
  int first_not_started = 0;
  longint last_progress = 0;
  bit stalled = 1'b0;

  // Guard pulses wait for their dump's retire
  localparam int unsigned GuardLead = 2;
  longint guard_cycle[NumChannels];
  logic guard_bank[NumChannels];
  logic guard_locked[NumChannels];
  logic [31:0] guard_period[NumChannels];

  int events_sent = 0;
  int updates_seen = 0;
  int latches_seen = 0;
  int inits_seen = 0;
  int lock_lost_seen = 0;
  int guards_seen = 0;
  int images_seen = 0;
  int queries_seen = 0;
  int forced_seen = 0;
  int discarded = 0;
  longint latency_min = 1 << 30;
  longint latency_max = 0;
  int min_peak = 0;
  string results[$];
  bit results_ok[$];

  // Reset as the design saw it at the previous edge
  logic dut_live = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    dut_live <= rst_n;
  end

  // File loading
  task automatic load(input string stim_path, input string exp_path);
    int fd;
    int efd;
    string kind;
    int last_control = -1;
    int last_of_chan[NumChannels];
    int burst = -1;
    item_t item;
    // Scanned into plain words first, because Verilator cannot scan into a
    // field of a packed struct
    logic [31:0] value[15];
    foreach (last_of_chan[c]) last_of_chan[c] = -1;
    fd  = $fopen(stim_path, "r");
    efd = $fopen(exp_path, "r");
    if (fd == 0 || efd == 0) $fatal(1, "cannot open %s or %s", stim_path, exp_path);

    while ($fscanf(
        fd, " %s", kind
    ) == 1) begin
      if (kind == "D" || kind == "L" || kind == "S") begin
        evt_t evt;
        expect_t exp_entry;
        if (burst < 0) $fatal(1, "event outside a burst");
        evt = '0;
        if (kind == "S") begin
          logic [31:0] rate;
          void'($fscanf(fd, " %h %h %h %h %h", value[0], value[1], value[2], value[3], rate));
          for (int k = 0; k < NumSums; k++) void'($fscanf(fd, " %h", value[4+k]));
          if ($fscanf(fd, " %h", value[14]) != 1) $fatal(1, "switch dump line without its width");
          evt.kind = EVT_DUMP;
          evt.p.dump.period = value[2];
          evt.p.dump.partial = value[3][0];
          evt.p.dump.two_bit = value[14][0];
          evt.p.dump.sw = 1'b1;
          evt.p.dump.rate = rate_change_e'(rate[1:0]);
          for (int k = 0; k < NumSums; k++) evt.p.dump.sums[k] = value[4+k][AccW-1:0];
        end else if (kind == "D") begin
          if ($fscanf(
                  fd,
                  " %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                  value[0],
                  value[1],
                  value[2],
                  value[3],
                  value[4],
                  value[5],
                  value[6],
                  value[7],
                  value[8],
                  value[9],
                  value[10],
                  value[11],
                  value[12],
                  value[13],
                  value[14]
              ) != 15)
            $fatal(1, "dump line ends early");
          evt.kind = EVT_DUMP;
          evt.p.dump.period = value[2];
          evt.p.dump.partial = value[3][0];
          evt.p.dump.two_bit = value[14][0];
          for (int k = 0; k < NumSums; k++) evt.p.dump.sums[k] = value[4+k][AccW-1:0];
        end else begin
          void'($fscanf(
              fd,
              " %h %h %h %h %h %h %h %h %h %h",
              value[0],
              value[1],
              value[2],
              value[3],
              value[4],
              value[5],
              value[6],
              value[7],
              value[8],
              value[9]
          ));
          evt.kind = EVT_LATCH;
          evt.p.latch.core.epoch = value[2];
          evt.p.latch.core.car_cycles = value[3];
          evt.p.latch.core.car_phase = value[4];
          evt.p.latch.core.code_period = value[5];
          evt.p.latch.core.chip = value[6][ChipW-1:0];
          evt.p.latch.core.code_frac = value[7];
          evt.p.latch.core.car_fw = value[8];
          evt.p.latch.core.code_fw = value[9];
        end
        evt.chan = ChanW'(items[burst].chan);
        evt.bank = value[1][0];
        if (items[burst].count == 2) $fatal(1, "more than two events in a burst");
        items[burst].evt[items[burst].count] = evt;
        items[burst].offset[items[burst].count] = int'(value[0]);
        items[burst].expect_index[items[burst].count] = expects.size();
        read_expected(efd, burst, items[burst].chan, exp_entry);
        if ((kind != "L") == (exp_entry.kind == "O") || exp_entry.kind == "K")
          $fatal(1, "expected line %s does not match event %s", exp_entry.kind, kind);
        expects[expects.size()-1].bank   = evt.bank;
        expects[expects.size()-1].period = value[2];
        items[burst].count++;
        continue;
      end

      burst = -1;
      item = blank_item();
      item.prev_control = last_control;
      item.prev_chan = -1;
      case (kind)
        "B": begin
          item.kind = ITEM_BURST;
          void'($fscanf(fd, " %d %h %d", item.engine, item.chan, item.gap));
        end
        "I": begin
          item.kind = ITEM_INIT;
          void'($fscanf(fd, " %h %h %h", item.chan, value[0], value[1]));
          item.words = '{car_fw: value[0], code_fw: value[1]};
        end
        "J": begin
          item.kind = ITEM_INIT;
          item.full = 1'b1;
          void'($fscanf(fd, " %h %h %h", item.chan, value[0], value[1]));
          item.words = '{car_fw: value[0], code_fw: value[1]};
          read_image(fd, item.image);
        end
        "M": begin
          item.kind = ITEM_IMAGE;
          void'($fscanf(fd, " %h", item.chan));
          read_image(fd, item.image);
        end
        "H": begin
          item.kind = ITEM_LOCK;
          void'($fscanf(fd, " %h %h", item.chan, item.data));
        end
        "T": begin
          item.kind = ITEM_INTEG;
          void'($fscanf(
              fd, " %h %h %h %h", item.chan, item.integ[0], item.integ[1], item.integ[2]
          ));
        end
        "W", "X", "N": begin
          item.kind = kind == "W" ? ITEM_WRITE : kind == "X" ? ITEM_WRITE_ERR : ITEM_WRITE_PENDING;
          void'($fscanf(fd, " %h %h %h", item.addr, item.data, item.strobe));
        end
        "R": begin
          item.kind = ITEM_READ;
          void'($fscanf(fd, " %h %h", item.addr, item.data));
        end
        "Y": begin
          item.kind = ITEM_READ_ERR;
          void'($fscanf(fd, " %h", item.addr));
        end
        "F", "G": begin
          item.kind = kind == "F" ? ITEM_FLIP : ITEM_FLIP_NOWAIT;
          void'($fscanf(fd, " %h", item.chan));
        end
        "Z", "Q": begin
          item.kind = kind == "Z" ? ITEM_IDLE : ITEM_RESET;
          void'($fscanf(fd, " %d", item.cycles));
        end
        default: $fatal(1, "unknown stimulus line %s", kind);
      endcase

      if (item.kind == ITEM_BURST || item.kind == ITEM_INIT) begin
        if (item.chan >= NumChannels) $fatal(1, "channel %0d out of range", item.chan);
        item.prev_chan = last_of_chan[item.chan];
        last_of_chan[item.chan] = items.size();
      end else begin
        last_control = items.size();
      end
      items.push_back(item);
      done.push_back(1'b0);
      started.push_back(1'b0);
      retired.push_back(0);
      if (item.kind == ITEM_BURST) burst = items.size() - 1;
      if (item.kind == ITEM_INIT) begin
        expect_t exp_entry;
        read_expected(efd, items.size() - 1, item.chan, exp_entry);
        if (exp_entry.kind != "K")
          $fatal(1, "expected line %s does not match an init", exp_entry.kind);
      end
    end
    $fclose(fd);
    $fclose(efd);
  endtask

  task automatic read_image(input int fd, output loop_image_t image);
    logic [31:0] word;
    for (int w = 0; w < LoopImageWords; w++) begin
      if ($fscanf(fd, " %h", word) != 1) $fatal(1, "image line ends early");
      image[32*w+:32] = word;
    end
  endtask

  function automatic item_t blank_item();
    item_t item;
    item.kind = ITEM_IDLE;
    item.engine = 0;
    item.chan = 0;
    item.gap = 0;
    item.count = 0;
    item.evt[0] = '0;
    item.evt[1] = '0;
    item.offset[0] = 0;
    item.offset[1] = 0;
    item.addr = '0;
    item.data = '0;
    item.strobe = '0;
    item.words = '0;
    item.full = 1'b0;
    item.image = '0;
    item.integ[0] = '0;
    item.integ[1] = '0;
    item.integ[2] = '0;
    item.cycles = 0;
    item.prev_control = -1;
    item.prev_chan = -1;
    item.expect_index[0] = -1;
    item.expect_index[1] = -1;
    return item;
  endfunction

  task automatic read_expected(input int efd, input int item, input int chan,
                               output expect_t entry);
    string kind;
    logic [31:0] value[16];
    entry.item = item;
    entry.lost = 1'b0;
    entry.words = '0;
    entry.obs = '0;
    entry.sent = 0;
    entry.locked = 1'b0;
    entry.bank = 1'b0;
    entry.period = '0;
    if ($fscanf(efd, " %s %h", kind, value[0]) != 2) $fatal(1, "expected.txt ends early");
    if (int'(value[0]) != chan)
      $fatal(1, "expected line for channel %0d, stimulus channel %0d", value[0], chan);
    entry.kind = kind[0];
    case (kind)
      "U", "V": begin
        void'($fscanf(efd, " %h %h %h", value[1], value[2], value[3]));
        entry.lost = value[1][0];
        entry.words.car_fw = value[2];
        entry.words.code_fw = value[3];
        if (kind == "V") begin
          void'($fscanf(efd, " %h", value[4]));
          entry.locked = value[4][0];
        end
      end
      "E": begin
        void'($fscanf(efd, " %h %h", value[1], value[2]));
        entry.words.car_fw  = value[1];
        entry.words.code_fw = value[2];
      end
      "O": begin
        if ($fscanf(
                efd,
                " %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                value[1],
                value[2],
                value[3],
                value[4],
                value[5],
                value[6],
                value[7],
                value[8],
                value[9],
                value[10],
                value[11],
                value[12],
                value[13],
                value[14]
            ) != 14)
          $fatal(1, "latch record line ends early");
        entry.obs.chan = ChanW'(chan);
        entry.obs.core.epoch = value[1];
        entry.obs.core.car_cycles = value[2];
        entry.obs.core.car_phase = value[3];
        entry.obs.core.code_period = value[4];
        entry.obs.core.chip = value[5][ChipW-1:0];
        entry.obs.core.code_frac = value[6];
        entry.obs.core.car_fw = value[7];
        entry.obs.core.code_fw = value[8];
        entry.obs.prompt_i = value[9][AccW-1:0];
        entry.obs.prompt_q = value[10][AccW-1:0];
        entry.obs.cn0 = value[11][Cn0W-1:0];
        entry.obs.lock = value[12][LockW-1:0];
        entry.obs.slips = value[13][SlipW-1:0];
        entry.obs.pscale = value[14][1:0];
      end
      "P", "K": ;
      default:  $fatal(1, "unknown expected line %s", kind);
    endcase
    chan_queue[chan].push_back(expects.size());
    expects.push_back(entry);
  endtask

  task automatic load_results(input string path);
    int fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 3) continue;
      results_ok.push_back(line[0] == "1");
      results.push_back(line.substr(2, line.len() - 1));
    end
    $fclose(fd);
  endtask

  // Progress pointers
  always @(posedge clk) begin
    while (first_not_done < items.size() && done[first_not_done]) begin
      first_not_done++;
      last_progress = cycle;
    end
    while (first_not_started < items.size() && started[first_not_started]) first_not_started++;
  end

  function automatic bit deps_met(input int index);
    int control = items[index].prev_control;
    int chan_prev = items[index].prev_chan;
    return (control < 0 || done[control]) && (chan_prev < 0 || done[chan_prev]);
  endfunction

  // Events sent in the last 64 cycles, both engines together
  longint recent[$];
  int rate_peak = 0;

  function automatic void note_rate();
    recent.push_back(cycle);
    while (recent[0] <= cycle - GroupsPerBurst) void'(recent.pop_front());
    if (recent.size() > rate_peak) rate_peak = recent.size();
  endfunction

  task automatic run_engine(input int engine);
    longint last_start = -1000;
    for (int index = 0; index < items.size(); index++) begin
      longint start;
      if (items[index].kind != ITEM_BURST || items[index].engine != engine) continue;
      while (!deps_met(index) || cycle < last_start + items[index].gap) @(posedge clk);
      start = cycle;
      last_start = start;
      for (int k = 0; k < items[index].count; k++) begin
        while (cycle < start + items[index].offset[k]) @(posedge clk);
        expects[items[index].expect_index[k]].sent = cycle;
        evt_valid[engine] <= 1'b1;
        evt_data[engine]  <= items[index].evt[k];
        events_sent++;
        note_rate();
        @(posedge clk);
        evt_valid[engine] <= 1'b0;
      end
      started[index] = 1'b1;
    end
  endtask

  // Register access on the unit bus
  task automatic reg_access(input logic write, input logic [31:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strobe, output logic [31:0] rdata, output logic err);
    int waited = 0;
    regs.req   <= 1'b1;
    regs.write <= write;
    regs.addr  <= addr[ApbAddrW-1:0];
    regs.wdata <= wdata;
    regs.wstrb <= strobe;
    do begin
      @(posedge clk);
      waited++;
      if (waited > AckLimit) begin
        $error("register access %05h: no ack within %0d cycles", addr, AckLimit);
        errors++;
        break;
      end
    end while (!regs.ack);
    rdata = regs.rdata;
    err   = regs.err;
    regs.req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic register_item(input int index);
    logic [31:0] rdata;
    logic err;
    item_t item = items[index];
    case (item.kind)
      ITEM_WRITE, ITEM_WRITE_ERR, ITEM_WRITE_PENDING: begin
        reg_access(1'b1, item.addr, item.data, item.strobe, rdata, err);
        if (err != (item.kind != ITEM_WRITE)) begin
          $error("write %05h = %08h strobe %h: PSLVERR %0b, expected %0b", item.addr, item.data,
                 item.strobe, err, item.kind != ITEM_WRITE);
          errors++;
        end
      end
      ITEM_READ, ITEM_READ_ERR: begin
        reg_access(1'b0, item.addr, '0, 4'hf, rdata, err);
        if (err != (item.kind == ITEM_READ_ERR) ||
            (item.kind == ITEM_READ && rdata !== item.data)) begin
          $error("read %05h: %08h PSLVERR %0b, expected %08h PSLVERR %0b", item.addr, rdata, err,
                 item.data, item.kind == ITEM_READ_ERR);
          errors++;
        end
      end
      default: $fatal(1, "not a register item");
    endcase
  endtask

  task automatic flip_bank(input int chan);
    bank.active[chan] <= ~bank.active[chan];
    bank.flip_valid   <= 1'b1;
    bank.flip_chan    <= ChanW'(chan);
    bank.copy_valid   <= 1'b1;
    bank.copy_chan    <= ChanW'(chan);
    @(posedge clk);
    bank.flip_valid <= 1'b0;
    bank.copy_valid <= 1'b0;
  endtask

  task automatic run_control();
    for (int index = 0; index < items.size(); index++) begin
      item_kind_e kind = items[index].kind;
      if (kind == ITEM_BURST) continue;
      case (kind)
        ITEM_INIT: begin
          while (!deps_met(index)) @(posedge clk);
          // A full init is made only for a parked channel
          if (items[index].full) while (first_not_done < index) @(posedge clk);
          init.req   <= 1'b1;
          init.chan  <= ChanW'(items[index].chan);
          init.words <= items[index].words;
          init.full  <= items[index].full;
          init.image <= items[index].image;
          do @(posedge clk); while (!init.ack);
          init.req  <= 1'b0;
          init.full <= 1'b0;
`ifdef VERILATOR
          // Under Verilator this clear is committed after the next init's request in the same
          // step, which would lose that request, so there it gets a cycle of its own
          @(posedge clk);
`endif
          started[index] = 1'b1;
        end
        ITEM_LOCK: begin
          while (first_not_done < index) @(posedge clk);
          bank.lock[items[index].chan] <= items[index].data[0];
          @(posedge clk);
          started[index] = 1'b1;
          done[index] = 1'b1;
        end
        ITEM_IMAGE: begin
          while (first_not_done < index) @(posedge clk);
          image.req  <= 1'b1;
          image.chan <= ChanW'(items[index].chan);
          do @(posedge clk); while (!image.valid);
          if (image.image !== items[index].image) begin
            $error("cycle %0d: image of channel %0d differs", cycle, items[index].chan);
            for (int w = 0; w < LoopImageWords; w++) begin
              if (image.image[32*w+:32] !== items[index].image[32*w+:32])
                $display(
                    "  word %0d: %08h, expected %08h",
                    w + 12,
                    image.image[32*w+:32],
                    items[index].image[32*w+:32]
                );
            end
            errors++;
          end
          images_seen++;
          image.req <= 1'b0;
          @(posedge clk);
          if (image.valid) begin
            $error("cycle %0d: second image for one request", cycle);
            errors++;
          end
          started[index] = 1'b1;
          done[index] = 1'b1;
        end
        ITEM_INTEG: begin
          int waited;
          while (first_not_done < index) @(posedge clk);
          integ.req  <= 1'b1;
          integ.chan <= ChanW'(items[index].chan);
          waited = 0;
          do begin
            @(posedge clk);
            waited++;
          end while (!integ.ack && waited < AckLimit);
          if (!integ.ack || integ.bit_start !== items[index].integ[0] ||
              32'(integ.len_old) !== items[index].integ[1] ||
              32'(integ.len_new) !== items[index].integ[2]) begin
            $error(
                "cycle %0d: channel %0d integration query: ack %0b S %0h old %0d new %0d, expected S %0h old %0d new %0d",
                cycle, items[index].chan, integ.ack, integ.bit_start, integ.len_old, integ.len_new,
                items[index].integ[0], items[index].integ[1], items[index].integ[2]);
            errors++;
          end
          queries_seen++;
          integ.req <= 1'b0;
          @(posedge clk);
          started[index] = 1'b1;
          done[index] = 1'b1;
        end
        ITEM_WRITE, ITEM_WRITE_ERR, ITEM_READ, ITEM_READ_ERR: begin
          while (first_not_done < index) @(posedge clk);
          register_item(index);
          started[index] = 1'b1;
          done[index] = 1'b1;
        end
        ITEM_FLIP: begin
          while (first_not_done < index) @(posedge clk);
          flip_bank(items[index].chan);
          repeat (FlipSettle) @(posedge clk);
          started[index] = 1'b1;
          done[index] = 1'b1;
        end
        ITEM_FLIP_NOWAIT: begin
          while (!deps_met(index) || first_not_started < index) @(posedge clk);
          flip_bank(items[index].chan);
          started[index] = 1'b1;
          done[index] = 1'b1;
        end
        ITEM_WRITE_PENDING: begin
          register_item(index);
          started[index] = 1'b1;
          done[index] = 1'b1;
        end
        ITEM_IDLE: begin
          while (first_not_done < index) @(posedge clk);
          repeat (items[index].cycles) @(posedge clk);
          started[index] = 1'b1;
          done[index] = 1'b1;
        end
        ITEM_RESET: begin
          while (!deps_met(index) || first_not_started < index) @(posedge clk);
          rst_n <= 1'b0;
          // The monitor still takes the outputs of the cycle before reset, so the queues are cleared a cycle later
          repeat (2) @(posedge clk);
          for (int earlier = 0; earlier < index; earlier++) begin
            if (!done[earlier]) discarded++;
            done[earlier] = 1'b1;
          end
          foreach (chan_queue[chan]) begin
            while (chan_queue[chan].size() != 0 && expects[chan_queue[chan][0]].item < index)
            void'(chan_queue[chan].pop_front());
          end
          foreach (guard_cycle[c]) guard_cycle[c] = -1;
          bank.active <= '0;
          repeat (items[index].cycles - 2) @(posedge clk);
          rst_n <= 1'b1;
          started[index] = 1'b1;
          done[index] = 1'b1;
          // The next register item goes out in the first cycle after reset
          if (index + 1 < items.size() && items[index+1].kind inside
              {ITEM_READ, ITEM_READ_ERR, ITEM_WRITE, ITEM_WRITE_ERR}) begin
            index++;
            register_item(index);
            started[index] = 1'b1;
            done[index] = 1'b1;
          end
        end
        default: $fatal(1, "unknown item");
      endcase
    end
  endtask

  // Output monitor
  task automatic retire_check(input int chan, input string what, output expect_t entry,
                              output bit ok);
    ok = 1'b0;
    if (chan_queue[chan].size() == 0) begin
      $error("cycle %0d: %s for channel %0d with nothing expected", cycle, what, chan);
      errors++;
      return;
    end
    entry = expects[chan_queue[chan].pop_front()];
    if (last_retire[chan] >= 0 && cycle - last_retire[chan] < RetireLatency + 1) begin
      $error("cycle %0d: channel %0d retired %0d cycles after its previous event", cycle, chan,
             cycle - last_retire[chan]);
      errors++;
    end
    last_retire[chan] = cycle;
    ok = 1'b1;
  endtask


  task automatic guard_check(input int chan, input expect_t entry);
    bit expected = entry.kind inside {"U", "V"};
    if (!expected) begin
      if (guard_cycle[chan] >= 0) begin
        $error("cycle %0d: channel %0d guard pulse for a dump without a complete integration",
               cycle, chan);
        errors++;
      end
    end else if (guard_cycle[chan] != cycle - GuardLead || guard_bank[chan] !== entry.bank ||
                 guard_period[chan] !== entry.period ||
                 (entry.kind == "V" && guard_locked[chan] !== entry.locked)) begin
      $error(
          "cycle %0d: channel %0d guard pulse at %0d bank %0b period %08h locked %0b, expected %0d %0b %08h %0b",
          cycle, chan, guard_cycle[chan], guard_bank[chan], guard_period[chan], guard_locked[chan],
          cycle - GuardLead, entry.bank, entry.period, entry.locked);
      errors++;
    end else begin
      guards_seen++;
    end
    guard_cycle[chan] = -1;
  endtask

  always @(posedge clk) begin
    if (dut_live && guard.valid) begin
      if (guard_cycle[guard.chan] >= 0) begin
        $error("cycle %0d: channel %0d second guard pulse before a retire", cycle, guard.chan);
        errors++;
      end
      guard_cycle[guard.chan]  = cycle;
      guard_bank[guard.chan]   = guard.bank;
      guard_period[guard.chan] = guard.period;
      guard_locked[guard.chan] = guard.locked;
    end
  end

  always @(posedge clk) begin
    if (dut_live) begin
      if (upd.upd_valid && !(upd.retire_valid && upd.retire_chan == upd.upd.chan)) begin
        $error("cycle %0d: loop update for channel %0d outside its retire cycle", cycle,
               upd.upd.chan);
        errors++;
      end
      if (latch.valid && !(upd.retire_valid && upd.retire_chan == latch.obs.chan)) begin
        $error("cycle %0d: latch record for channel %0d outside its retire cycle", cycle,
               latch.obs.chan);
        errors++;
      end
      if (lock_lost_valid && !(upd.retire_valid && upd.retire_chan == lock_lost_chan)) begin
        $error("cycle %0d: lock lost for channel %0d outside its retire cycle", cycle,
               lock_lost_chan);
        errors++;
      end

      if (upd.retire_valid) begin
        expect_t entry;
        bit ok;
        int chan;
        longint latency;
        chan = int'(upd.retire_chan);
        retire_check(chan, "retire", entry, ok);
        if (ok) begin
          latency = cycle - entry.sent;
          latency_min = latency < latency_min ? latency : latency_min;
          latency_max = latency > latency_max ? latency : latency_max;
          if (latency < RetireLatency || latency > LatencyLimit) begin
            $error("cycle %0d: channel %0d event retired %0d cycles after it was sent", cycle,
                   chan, latency);
            errors++;
          end
          if (entry.kind != "O") guard_check(chan, entry);
          case (entry.kind)
            "E": begin
              if (!upd.upd_valid || upd.upd.words !== entry.words || latch.valid || lock_lost_valid) begin
                $error(
                    "cycle %0d: channel %0d rate change: update %0b car_fw %08h code_fw %08h, expected %08h %08h",
                    cycle, chan, upd.upd_valid, upd.upd.words.car_fw, upd.upd.words.code_fw,
                    entry.words.car_fw, entry.words.code_fw);
                errors++;
              end
              forced_seen++;
            end
            "U", "V": begin
              if (!upd.upd_valid || upd.upd.words !== entry.words || latch.valid ||
                  lock_lost_valid !== entry.lost) begin
                $error("cycle %0d: channel %0d dump: %s, expected %s", cycle, chan,
                       $sformatf("update %0b car_fw %08h code_fw %08h lost %0b", upd.upd_valid,
                                 upd.upd.words.car_fw, upd.upd.words.code_fw, lock_lost_valid),
                       $sformatf("car_fw %08h code_fw %08h lost %0b", entry.words.car_fw,
                                 entry.words.code_fw, entry.lost));
                errors++;
              end
              updates_seen++;
              lock_lost_seen += entry.lost;
            end
            "P": begin
              if (upd.upd_valid || latch.valid || lock_lost_valid) begin
                $error("cycle %0d: channel %0d dump without a complete integration: %s", cycle,
                       chan, $sformatf("update %0b latch %0b lost %0b", upd.upd_valid, latch.valid,
                                       lock_lost_valid));
                errors++;
              end
            end
            "O": begin
              if (!latch.valid || latch.obs !== entry.obs || upd.upd_valid || lock_lost_valid) begin
                $error("cycle %0d: channel %0d latch: valid %0b %s, expected %s", cycle, chan,
                       latch.valid, $sformatf(
                                        "prompt %06h %06h scale %0d cn0 %04h lock %h slips %04h",
                                        latch.obs.prompt_i, latch.obs.prompt_q, latch.obs.pscale,
                                        latch.obs.cn0, latch.obs.lock, latch.obs.slips),
                       $sformatf("prompt %06h %06h scale %0d cn0 %04h lock %h slips %04h",
                                 entry.obs.prompt_i, entry.obs.prompt_q, entry.obs.pscale,
                                 entry.obs.cn0, entry.obs.lock, entry.obs.slips));
                if (latch.obs.core !== entry.obs.core)
                  $display("  latch fields differ: %h / %h", latch.obs.core, entry.obs.core);
                errors++;
              end
              latches_seen++;
            end
            default: begin
              $error("cycle %0d: channel %0d retired an event where an init was expected", cycle,
                     chan);
              errors++;
            end
          endcase
          retired[entry.item]++;
          if (retired[entry.item] == items[entry.item].count) done[entry.item] = 1'b1;
        end
      end

      if (init.ack) begin
        expect_t entry;
        bit ok;
        int chan;
        chan = int'(init.chan);
        if (!init.req) begin
          $error("cycle %0d: init ack without a request", cycle);
          errors++;
        end else begin
          retire_check(chan, "init ack", entry, ok);
          if (ok) begin
            if (entry.kind != "K") begin
              $error("cycle %0d: channel %0d init acknowledged where an event was expected", cycle,
                     chan);
              errors++;
            end
            inits_seen++;
            done[entry.item] = 1'b1;
          end
        end
      end
    end else if ((cycle > 0) && (upd.retire_valid === 1'b1 || upd.upd_valid === 1'b1 ||
                 latch.valid === 1'b1 || init.ack === 1'b1 || regs.ack === 1'b1 ||
                 guard.valid === 1'b1 || image.valid === 1'b1 || integ.ack === 1'b1)) begin
      // From the second edge on, because the outputs hold their initial
      // values until the first reset edge, random ones in Verilator
      $error("cycle %0d: output pulse while in reset", cycle);
      errors++;
    end
  end

  initial begin
    string stim_path = "stimulus.txt";
    string exp_path = "expected.txt";
    string res_path = "results.txt";
    void'($value$plusargs("stimulus=%s", stim_path));
    void'($value$plusargs("expected=%s", exp_path));
    void'($value$plusargs("results=%s", res_path));
    void'($value$plusargs("min_peak=%d", min_peak));

    evt_valid[0] = 1'b0;
    evt_valid[1] = 1'b0;
    evt_data[0] = '0;
    evt_data[1] = '0;
    init.req = 1'b0;
    init.chan = '0;
    init.words = '0;
    init.full = 1'b0;
    init.image = '0;
    foreach (guard_cycle[c]) guard_cycle[c] = -1;
    image.req = 1'b0;
    image.chan = '0;
    integ.req = 1'b0;
    integ.chan = '0;
    bank.active = '0;
    bank.flip_valid = 1'b0;
    bank.flip_chan = '0;
    bank.copy_valid = 1'b0;
    bank.copy_chan = '0;
    bank.lock = '0;
    regs.req = 1'b0;
    regs.write = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    foreach (last_retire[c]) last_retire[c] = -1;

    load(stim_path, exp_path);
    load_results(res_path);
    $display("loaded %0d items, %0d expected outputs", items.size(), expects.size());

    powerup = $test$plusargs("powerup");
    repeat (ResetCycles) @(posedge clk);
    if (powerup) powerup_fill();
    rst_n <= 1'b1;
    @(posedge clk);

    fork
      run_engine(0);
      run_engine(1);
      run_control();
      begin
        while (first_not_done < items.size()) begin
          @(posedge clk);
          if (cycle - last_progress > StallLimit) begin
            $error("no progress for %0d cycles at item %0d", StallLimit, first_not_done);
            errors++;
            stalled = 1'b1;
            break;
          end
        end
      end
    join_any
    wait (first_not_done >= items.size() || stalled);
    repeat (LatencyLimit) @(posedge clk);

    foreach (chan_queue[chan]) begin
      if (chan_queue[chan].size() != 0) begin
        $error("channel %0d: %0d expected outputs never came", chan, chan_queue[chan].size());
        errors++;
      end
    end

    $display(
        "cycles %0d, events sent %0d, updates %0d, latch records %0d, inits %0d, lock lost %0d",
        cycle, events_sent, updates_seen, latches_seen, inits_seen, lock_lost_seen);
    $display("event latency %0d to %0d cycles, items discarded by reset %0d", latency_min,
             latency_max, discarded);
    $display("guard pulses %0d, images %0d, integration queries %0d, rate-change updates %0d",
             guards_seen, images_seen, queries_seen, forced_seen);
    foreach (guard_cycle[c]) begin
      if (guard_cycle[c] >= 0) begin
        $error("channel %0d: guard pulse at cycle %0d never retired", c, guard_cycle[c]);
        errors++;
      end
    end
    $display("peak of %0d events in %0d cycles", rate_peak, GroupsPerBurst);
    if (rate_peak < min_peak) begin
      $error("event rate never reached %0d events in %0d cycles", min_peak, GroupsPerBurst);
      errors++;
    end
    foreach (results[i]) begin
      $write("%s", results[i]);
      if (!results_ok[i]) begin
        $error("model result out of its limit: %s", results[i]);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "loop replay failed");
    end
    $finish;
  end

endmodule

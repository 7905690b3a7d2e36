// Sample input testbench: random samples in, ring contents read back through both ports, and the
// width registers against a reference of the stamp rules kept in the bench
`timescale 1ps / 1ps
module lfg_tb_sample_in_bench
  import lfg_pkg::*;
#(
    parameter logic [TickW-1:0] TickStart = '0
);

  localparam int ClkHalf = 1111;
  localparam int SmpHalf = 12219;
  localparam int ResetSmpCycles = 20;
  localparam int CoreResetCycles = 400;
  localparam int WatchdogCycles = 3_000_000;
  localparam int SearchSpan = 40_000;
  localparam logic [ApbAddrW-1:0] RegBase = 20'h00200;
  localparam logic [ApbAddrW-1:0] BalCtrl = RegBase + 'h00;
  localparam logic [ApbAddrW-1:0] BalSeq = RegBase + 'h04;
  localparam logic [ApbAddrW-1:0] BalIL1 = RegBase + 'h08;
  localparam logic [ApbAddrW-1:0] BalQL1 = RegBase + 'h0c;
  localparam logic [ApbAddrW-1:0] BalIL5 = RegBase + 'h10;
  localparam logic [ApbAddrW-1:0] BalQL5 = RegBase + 'h14;
  localparam logic [ApbAddrW-1:0] WordLost = RegBase + 'h18;
  localparam logic [ApbAddrW-1:0] BandPage = RegBase + 'h40;
  localparam int unsigned BandStride = 'h40;
  localparam int unsigned OffWidth = 'h00;
  localparam int unsigned OffWidthStatus = 'h04;
  localparam int unsigned OffStampLo = 'h08;
  localparam int unsigned OffStampHi = 'h0c;
  localparam int unsigned OffGainCfg = 'h10;
  localparam logic [RegW-1:0] GainCfgReset = 32'h5555_0560;
  localparam int SwitchSpacing = 799;
  localparam logic [7:0] GainReset = 8'd128;

  // Clocks and resets
  logic clk = 1'b0;
  logic smp_clk = 1'b0;
  logic rst_n = 1'b0;
  logic smp_rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string scenario;

  initial forever #(ClkHalf) clk = ~clk;

  // Runs of many blocks take a sample clock close to the core clock
  initial begin
    int phase;
    int half;
    if (!$value$plusargs("smp_half=%d", half)) half = SmpHalf;
    phase = $urandom_range(0, 2 * half - 1);
    #(phase);
    forever #(half) smp_clk = ~smp_clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Checks
  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  function automatic void expect_count(string what, int seen, int expected);
    if (seen != expected) fail($sformatf("%0d %s, expected %0d", seen, what, expected));
  endfunction

  // Device
  logic l1_i, l1_q, l5_i, l5_q;
  logic l1_i_mag, l1_q_mag, l5_i_mag, l5_q_mag;
  logic [7:0] l1_gain, l5_gain;
  logic [4:0] err_set;
  logic [TickW-1:0] smp_tick;
  lfg_ring_rd_if rd0 ();
  lfg_ring_rd_if rd1 ();
  lfg_ring_status_if status ();
  lfg_reg_if reg_bus ();

  lfg_sample_in #(
      .TickStart(TickStart)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .smp_clk  (smp_clk),
      .smp_rst_n(smp_rst_n),
      .l1_i     (l1_i),
      .l1_q     (l1_q),
      .l5_i     (l5_i),
      .l5_q     (l5_q),
      .l1_i_mag (l1_i_mag),
      .l1_q_mag (l1_q_mag),
      .l5_i_mag (l5_i_mag),
      .l5_q_mag (l5_q_mag),
      .rd0      (rd0),
      .rd1      (rd1),
      .status   (status),
      .reg_bus  (reg_bus),
      .err_set  (err_set),
      .smp_tick (smp_tick),
      .l1_gain  (l1_gain),
      .l5_gain  (l5_gain),
      // The acquisition tap is checked at the top level
      /* verilator lint_off PINCONNECTEMPTY */
      .tap_valid(),
      .tap_words()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Front-end model: random signs and magnitudes, one history entry per
  // sampling position, signs in bits 3:0 and magnitudes in bits 7:4
  bit [7:0] history[$];
  int smp_release_edge[$];

  always @(negedge smp_clk) begin
    {l5_q_mag, l5_i_mag, l1_q_mag, l1_i_mag, l5_q, l5_i, l1_q, l1_i} <= 8'($urandom);
  end

  always @(posedge smp_clk) begin
    history.push_back({l5_q_mag, l5_i_mag, l1_q_mag, l1_i_mag, l5_q, l5_i, l1_q, l1_i});
  end

  // A one-bit slot holds zeros in the magnitude half
  function automatic logic [WordW-1:0] expected_word(int position, int band, bit two_bit);
    logic [WordW-1:0] word;
    word = '0;
    for (int k = 0; k < SamplesPerWord; k++) begin
      word[2*k]   = history[position+k][2*band];
      word[2*k+1] = history[position+k][2*band+1];
      if (two_bit) begin
        word[SignWordW+2*k]   = history[position+k][4+2*band];
        word[SignWordW+2*k+1] = history[position+k][4+2*band+1];
      end
    end
    return word;
  endfunction

  // Offset from tick to history position, one per sample-domain run
  logic [TickW-1:0] edge_offset[int];
  int run_id = 0;
  bit smp_reset_seen = 1'b0;

  function automatic int find_edge(logic [WordW-1:0] data, int band);
    int last;
    last = history.size() - SamplesPerWord;
    for (int position = last; position >= 0 && position > last - SearchSpan; position--) begin
      if (expected_word(position, band, 1'b0) == {{SignWordW{1'b0}}, data[SignWordW-1:0]}) begin
        return position;
      end
    end
    return -1;
  endfunction

  function automatic void check_word(int run, int band, logic [TickW-1:0] tag,
                                     logic [WordW-1:0] data, bit two_bit, string where);
    int position;
    logic [TickW-1:0] position_tick;
    if (!edge_offset.exists(run)) begin
      position = find_edge(data, band);
      if (position < 0) begin
        fail($sformatf("%s: band %0d tag %h matches no sample history", where, band, tag));
        return;
      end
      edge_offset[run] = TickW'(position) - tag;
      $display("run %0d: tick %h is history position %0d", run, tag, position);
      return;
    end
    position_tick = tag + edge_offset[run];
    position = int'(position_tick);
    if (position < 0 || position + SamplesPerWord > history.size()) begin
      fail($sformatf("%s: band %0d tag %h outside the history", where, band, tag));
    end else if (expected_word(position, band, two_bit) != data) begin
      fail($sformatf(
           "%s: band %0d tag %h width %0d data %h expected %h",
           where,
           band,
           tag,
           two_bit + 1,
           data,
           expected_word(
               position, band, two_bit
           )
           ));
    end
  endfunction

  // Status monitor
  typedef struct {
    int                   run;
    logic [BlockW-1:0]    num;
    logic [RingSlotW-1:0] slot;
    bit [1:0]             two_bit;
  } block_t;

  typedef struct {
    int                   run;
    bit                   band;
    logic [RingAddrW-1:0] addr;
    logic [TickW-1:0]     tag;
    bit                   two_bit;
    longint               due;
  } read_t;

  read_t read_jobs[2][$];
  bit read_open[2] = '{1'b0, 1'b0};
  read_t in_flight[2][$];
  int blocks_done = 0;
  int words_done = 0;
  int time_lost_count = 0;
  int band_lost_count[2] = '{0, 0};
  int err_set_count[3] = '{0, 0, 0};
  int reads_checked = 0;
  int two_bit_reads = 0;
  int wraps_seen = 0;
  bit restart_seen = 1'b1;
  bit block_seen = 1'b0;
  logic [BlockW-1:0] last_block;
  logic [RingSlotW-1:0] next_slot = '0;
  logic [TickW-1:0] last_tick;
  bit tick_seen = 1'b0;
  logic [TickW-1:0] restart_tag;
  logic [TickW-1:0] written_tags[$];

  // Width reference. It follows the register accesses and the ring writer's
  // progress cycle by cycle and decides, independently of the design, the
  // answer of each width-page access and the width of each block.
  bit ref_two_bit[2];
  bit ref_written[2];
  bit ref_pending[2];
  bit ref_switched[2];
  logic [BlockW-1:0] ref_switch_blk[2];
  logic [BlockW-1:0] ref_pend_blk[2];
  logic [BlockW-1:0] ref_stamp[2];
  bit ref_blk_seen;
  logic [BlockW-1:0] ref_last_blk;
  bit access_taken = 1'b0;
  bit ref_known;
  bit ref_err;
  logic [RegW-1:0] ref_rdata;
  int switches = 0;
  int width_refusals = 0;
  int width_accepts = 0;

  function automatic void ref_reset();
    for (int band = 0; band < NumBands; band++) begin
      ref_two_bit[band]  = 1'b0;
      ref_written[band]  = 1'b0;
      ref_pending[band]  = 1'b0;
      ref_switched[band] = 1'b0;
      ref_switch_blk[band] = '0;
      ref_stamp[band]    = '0;
    end
    ref_blk_seen = 1'b0;
    ref_last_blk = '0;
  endfunction

  function automatic bit ref_settle(int band);
    ref_pending[band] = 1'b0;
    if (ref_written[band] != ref_two_bit[band]) begin
      ref_two_bit[band] = ref_written[band];
      ref_switched[band] = 1'b1;
      ref_switch_blk[band] = ref_pend_blk[band];
      switches++;
      $display("cycle %0d: band %0d switches to %0d bits at block %h", cycle, band,
               ref_two_bit[band] + 1, ref_pend_blk[band]);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Blocks completed since the last switch took force, by block number as the
  // model counts them
  function automatic longint ref_gap(int band);
    return longint'(ref_last_blk) - (longint'(ref_switch_blk[band]) - 1);
  endfunction

  function automatic bit ref_spacing(int band);
    return ref_switched[band] && ref_gap(band) < SwitchSpacing;
  endfunction

  // Answer of a width-page access taken in this cycle, before this cycle's
  // block completion or time lost
  function automatic void ref_access();
    int band;
    int offset;
    bit value;
    ref_known = 1'b0;
    ref_err   = 1'b0;
    ref_rdata = '0;
    if (reg_bus.addr < BandPage || reg_bus.addr >= BandPage + 2 * BandStride) return;
    band   = (reg_bus.addr - BandPage) / BandStride;
    offset = (reg_bus.addr - BandPage) % BandStride;
    if (offset >= OffGainCfg) return;
    ref_known = 1'b1;
    if (reg_bus.write) begin
      ref_err = offset != OffWidth;
      if (offset != OffWidth) return;
      value = reg_bus.wstrb[0] ? reg_bus.wdata[0] : ref_written[band];
      if (!ref_blk_seen || status.time_lost) begin
        ref_err = 1'b1;
      end else if (ref_spacing(band)) begin
        ref_err = 1'b1;
      end else begin
        ref_written[band]  = value;
        ref_pending[band]  = 1'b1;
        ref_pend_blk[band] = ref_last_blk + 2;
        ref_stamp[band]    = ref_last_blk + 2;
      end
      if (ref_err) width_refusals++;
      else width_accepts++;
      return;
    end
    case (offset)
      OffWidth: ref_rdata = RegW'(ref_written[band]);
      OffWidthStatus: ref_rdata = RegW'({ref_spacing(band), ref_pending[band], ref_two_bit[band]});
      OffStampLo: ref_rdata = ref_stamp[band][31:0];
      OffStampHi: ref_rdata = RegW'(ref_stamp[band][BlockW-1:32]);
      default: ref_err = 1'b1;
    endcase
  endfunction

  function automatic void ref_block_done(logic [BlockW-1:0] num);
    for (int band = 0; band < NumBands; band++) begin
      if (ref_pending[band]) begin
        if (num + 1 != ref_pend_blk[band])
          fail($sformatf(
               "band %0d: block %h completes with a write pending for block %h",
               band,
               num,
               ref_pend_blk[band]
               ));
        void'(ref_settle(band));
      end
    end
    ref_last_blk = num;
    ref_blk_seen = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      restart_seen = 1'b1;
      tick_seen    = 1'b0;
      next_slot    = '0;
      access_taken = 1'b0;
      ref_reset();
    end else begin
      if (reg_bus.req && !access_taken) begin
        access_taken = 1'b1;
        ref_access();
      end else if (!reg_bus.req) begin
        access_taken = 1'b0;
      end
      if (status.time_lost) begin
        for (int band = 0; band < NumBands; band++) begin
          if (ref_pending[band]) void'(ref_settle(band));
        end
        ref_blk_seen = 1'b0;
        time_lost_count++;
        restart_seen = 1'b1;
        if (status.time_valid) fail("time_valid high with time_lost");
      end
      for (int band = 0; band < NumBands; band++) begin
        if (status.band_lost[band]) band_lost_count[band]++;
      end
      for (int bit_index = 0; bit_index < 3; bit_index++) begin
        if (err_set[bit_index]) err_set_count[bit_index]++;
      end
      if (err_set[2:0] != {status.band_lost, status.time_lost})
        fail($sformatf("err_set %b does not follow the status pulses", err_set));
      if (status.word_done) begin
        logic [TickW-1:0] tag;
        words_done++;
        tag = status.wr_tick - TickW'(SamplesPerWord);
        written_tags.push_back(tag);
        if (!status.time_valid) fail("word_done without time_valid");
        if (tick_seen && !restart_seen && tag != last_tick)
          fail($sformatf("wr_tick jumped from %h to %h", last_tick, status.wr_tick));
        if (restart_seen) begin
          // The first word after a sample-domain reset starts a new run
          if (smp_reset_seen) begin
            smp_reset_seen = 1'b0;
            run_id++;
          end
          if (tag[SampleInBlockW-1:0] != '0)
            fail($sformatf("restart at tag %h, not a block boundary", tag));
          restart_tag = tag;
          block_seen  = 1'b0;
        end
        restart_seen = 1'b0;
        tick_seen    = 1'b1;
        last_tick    = status.wr_tick;
      end
      if (status.blk_done) begin
        block_t block;
        blocks_done++;
        if (!status.word_done) fail("blk_done without word_done");
        if (status.wr_tick != {status.blk_num + 1'b1, 9'd0})
          fail($sformatf("blk_done: block %h with wr_tick %h", status.blk_num, status.wr_tick));
        if (block_seen && status.blk_num != last_block + 1'b1)
          fail($sformatf("block %h follows %h", status.blk_num, last_block));
        if (block_seen && status.blk_num == '0) wraps_seen++;
        if (status.blk_slot != next_slot)
          fail($sformatf("block slot %0d, expected %0d", status.blk_slot, next_slot));
        next_slot = (status.blk_slot == RingSlotW'(RingBlocks - 1)) ? '0 : status.blk_slot + 1'b1;
        last_block = status.blk_num;
        block_seen = 1'b1;
        block.run = run_id;
        block.num = status.blk_num;
        block.slot = status.blk_slot;
        block.two_bit = {ref_two_bit[1], ref_two_bit[0]};
        queue_block(block);
        ref_block_done(status.blk_num);
      end
    end
  end

  function automatic void queue_block(block_t block);
    for (int word = 0; word < WordsPerBlock; word++) begin
      for (int band = 0; band < NumBands; band++) begin
        read_t job;
        int port;
        job.run = block.run;
        job.band = band[0];
        job.addr = {block.slot, 3'(word)};
        job.tag = {block.num, 9'd0} + TickW'(word * SamplesPerWord);
        job.two_bit = block.two_bit[band];
        port = $urandom_range(0, 1);
        read_jobs[port].push_back(job);
      end
    end
  endfunction

  // Two reads of one ring alternate between the engines
  int last_winner = -1;
  int conflicts = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_winner = -1;
    end else if (rd0.req && rd1.req && rd0.band == rd1.band && (rd0.gnt || rd1.gnt)) begin
      conflicts++;
      if (rd0.gnt && rd1.gnt) begin
        fail($sformatf("both ports granted on ring %0d", rd0.band));
      end else if (last_winner == (rd0.gnt ? 0 : 1)) begin
        fail($sformatf("port %0d granted twice in a row on a shared ring", last_winner));
      end
      last_winner = rd0.gnt ? 0 : 1;
    end
  end

  // Engine read models
  // A request is driven on the falling edge, and the grant is sampled a
  // quarter cycle later, once the combinational grant has settled.
  task automatic drive_port(int port, virtual lfg_ring_rd_if bus);
    read_t current;
    bit busy = 1'b0;
    forever begin
      @(negedge clk);
      read_open[port] = busy;
      if (!rst_n) begin
        busy = 1'b0;
        bus.req = 1'b0;
        in_flight[port].delete();
        continue;
      end
      if (bus.rvalid) begin
        if (in_flight[port].size() == 0) begin
          fail($sformatf("port %0d: rvalid without a read", port));
        end else begin
          read_t done;
          done = in_flight[port].pop_front();
          if (done.due != cycle)
            fail($sformatf("port %0d: data at cycle %0d, due %0d", port, cycle, done.due));
          check_word(done.run, done.band, done.tag, bus.rdata, done.two_bit, $sformatf(
                     "port %0d", port));
          if (bus.two_bit !== done.two_bit)
            fail($sformatf(
                 "port %0d: band %0d tag %h two_bit %b, expected %b",
                 port,
                 done.band,
                 done.tag,
                 bus.two_bit,
                 done.two_bit
                 ));
          if (done.two_bit) two_bit_reads++;
          reads_checked++;
        end
      end
      if (!busy) begin
        bus.req = 1'b0;
        if (read_jobs[port].size() > 0 && $urandom_range(0, 3) == 0) begin
          current  = read_jobs[port].pop_front();
          busy     = 1'b1;
          bus.req  = 1'b1;
          bus.band = current.band;
          bus.addr = current.addr;
        end
      end
      #(ClkHalf / 2);
      if (rst_n && busy && bus.gnt) begin
        current.due = cycle + 2;
        in_flight[port].push_back(current);
        busy = 1'b0;
      end
    end
  endtask

  initial begin
    rd0.req = 1'b0;
    rd1.req = 1'b0;
    fork
      drive_port(0, rd0);
      drive_port(1, rd1);
    join_none
  end

  // Register bus
  // Testbench drivers work on the falling edge, clear of the design's updates
  // With sync set the request waits for the cycle of a block completion (1)
  // or of a time lost (2), so the unit takes it in that cycle.
  task automatic reg_access(input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [RegW-1:0] wdata, input logic [3:0] wstrb,
                            output logic [RegW-1:0] rdata, output logic err, input int sync = 0);
    int wait_cycles;
    @(negedge clk);
    if (sync == 1) while (!status.blk_done) @(negedge clk);
    if (sync == 2) while (!status.time_lost) @(negedge clk);
    reg_bus.req   = 1'b1;
    reg_bus.write = write;
    reg_bus.addr  = addr;
    reg_bus.wdata = wdata;
    reg_bus.wstrb = wstrb;
    wait_cycles   = 0;
    do begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 64) begin
        fail($sformatf("register %h: no ack in 64 cycles", addr));
        break;
      end
    end while (!reg_bus.ack);
    rdata = reg_bus.rdata;
    err   = reg_bus.err;
    if ((write || err) && rdata !== '0)
      fail($sformatf("register %h: read data %h on a write or an error", addr, rdata));
    // The request stays up through the acknowledge cycle
    @(negedge clk);
    reg_bus.req = 1'b0;
  endtask

  task automatic expect_read(input logic [ApbAddrW-1:0] addr, input logic [RegW-1:0] value);
    logic [RegW-1:0] rdata;
    logic err;
    reg_access(1'b0, addr, '0, '0, rdata, err);
    if (err || rdata !== value)
      fail($sformatf("read %h: %h err %b, expected %h", addr, rdata, err, value));
  endtask

  task automatic expect_write(input logic [ApbAddrW-1:0] addr, input logic [RegW-1:0] value,
                              input logic [3:0] wstrb, input bit want_err);
    logic [RegW-1:0] rdata;
    logic err;
    reg_access(1'b1, addr, value, wstrb, rdata, err);
    if (err !== want_err)
      fail($sformatf("write %h = %h: err %b, expected %b", addr, value, err, want_err));
  endtask

  task automatic expect_read_err(input logic [ApbAddrW-1:0] addr);
    logic [RegW-1:0] rdata;
    logic err;
    reg_access(1'b0, addr, '0, '0, rdata, err);
    if (err !== 1'b1) fail($sformatf("read %h: no error", addr));
  endtask

  // Width page accesses, checked against the width reference
  task automatic width_access(input bit write, input int band, input int offset,
                              input logic [RegW-1:0] wdata = '0, input logic [3:0] wstrb = 4'b1111,
                              input int sync = 0);
    logic [RegW-1:0] rdata;
    logic err;
    logic [ApbAddrW-1:0] addr;
    addr = BandPage + ApbAddrW'(band * BandStride + offset);
    reg_access(write, addr, wdata, wstrb, rdata, err, sync);
    if (!ref_known) begin
      fail($sformatf("%h is not a width register", addr));
    end else if (err !== ref_err || (!write && !err && rdata !== ref_rdata)) begin
      fail($sformatf(
           "%s %h: data %h err %b, expected %h err %b",
           write ? "write" : "read",
           addr,
           rdata,
           err,
           write ? '0 : ref_rdata,
           ref_err
           ));
    end
  endtask

  task automatic width_write(input int band, input bit value, input bit want_err,
                             input int sync = 0);
    width_access(1'b1, band, OffWidth, RegW'(value), 4'b0001, sync);
    if (ref_err !== want_err)
      fail($sformatf(
           "band %0d WIDTH write of %0d: reference err %b, the scenario expects %b",
           band,
           value,
           ref_err,
           want_err
           ));
  endtask

  task automatic width_status(input int band);
    width_access(1'b0, band, OffWidth);
    width_access(1'b0, band, OffWidthStatus);
    width_access(1'b0, band, OffStampLo);
    width_access(1'b0, band, OffStampHi);
  endtask

  task automatic after_block();
    @(negedge clk);
    while (!status.blk_done) @(negedge clk);
  endtask

  // Steps
  task automatic wait_blocks(int count);
    int target;
    target = blocks_done + count;
    while (blocks_done < target) @(posedge clk);
  endtask

  task automatic wait_word();
    @(negedge clk);
    while (!status.word_done) @(negedge clk);
  endtask

  task automatic reset_both();
    rst_n     <= 1'b0;
    smp_rst_n <= 1'b0;
    repeat (ResetSmpCycles) @(posedge smp_clk);
    if ($urandom_range(0, 1)) begin
      @(posedge smp_clk);
      smp_rst_n <= 1'b1;
      smp_release_edge.push_back(history.size());
      repeat ($urandom_range(0, 40)) @(posedge clk);
      @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      @(posedge clk);
      rst_n <= 1'b1;
      repeat ($urandom_range(0, 40)) @(posedge clk);
      @(posedge smp_clk);
      smp_rst_n <= 1'b1;
      smp_release_edge.push_back(history.size());
    end
  endtask

  task automatic sample_reset();
    smp_reset_seen = 1'b1;
    @(posedge smp_clk);
    smp_rst_n <= 1'b0;
    repeat (ResetSmpCycles) @(posedge smp_clk);
    smp_rst_n <= 1'b1;
    smp_release_edge.push_back(history.size());
  endtask

  // Core reset with an access in the first cycle after it ends. Width-page
  // answers come from the reference, others are given.
  task automatic core_reset_then(input bit write, input logic [ApbAddrW-1:0] addr,
                                 input logic [RegW-1:0] wdata, input logic [RegW-1:0] want_data,
                                 input bit want_err, input logic [3:0] wstrb = 4'b1111);
    int wait_cycles;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (CoreResetCycles + $urandom_range(0, 100)) @(negedge clk);
    rst_n         = 1'b1;
    reg_bus.req   = 1'b1;
    reg_bus.write = write;
    reg_bus.addr  = addr;
    reg_bus.wdata = wdata;
    reg_bus.wstrb = wstrb;
    wait_cycles   = 0;
    do begin
      @(negedge clk);
      wait_cycles++;
    end while (!reg_bus.ack && wait_cycles < 64);
    if (ref_known) begin
      want_err  = ref_err;
      want_data = write ? '0 : ref_rdata;
    end
    if (!reg_bus.ack || reg_bus.err !== want_err || reg_bus.rdata !== want_data)
      fail($sformatf(
           "first access to %h after core reset: ack %b err %b data %h, expected err %b data %h",
           addr,
           reg_bus.ack,
           reg_bus.err,
           reg_bus.rdata,
           want_err,
           want_data
           ));
    @(negedge clk);
    reg_bus.req = 1'b0;
  endtask

  // Drop one pushed word on the selected bands
  logic [1:0] kept_bands;

  task automatic lose_word(logic [1:0] bands);
    kept_bands = ~bands;
    @(negedge smp_clk);
    while (dut.word_push == '0) @(negedge smp_clk);
    force dut.word_push = kept_bands;
    @(negedge smp_clk);
    release dut.word_push;
  endtask

  // Balance windows of 2^log words, counted from a restart
  task automatic check_balance(int log);
    int first;
    int windows_before;
    logic [RegW-1:0] rdata;
    logic err;
    reg_access(1'b0, BalSeq, '0, '0, rdata, err);
    windows_before = int'(rdata);
    wait_word();
    expect_write(BalCtrl, RegW'(log), 4'b0001, 1'b0);
    first = written_tags.size();
    for (int window = 0; window < 3; window++) begin
      logic [RegW-1:0] expected[4];
      while (written_tags.size() < first + (window + 1) * (1 << log)) @(posedge clk);
      repeat (20) @(posedge clk);
      expected = '{default: 0};
      for (int word = 0; word < (1 << log); word++) begin
        logic [TickW-1:0] tag;
        int position;
        tag = written_tags[first+window*(1<<log)+word];
        position = int'(tag + edge_offset[run_id]);
        for (int k = 0; k < SamplesPerWord; k++) begin
          for (int part = 0; part < 4; part++) begin
            if (!history[position+k][part]) expected[part]++;
          end
        end
      end
      expect_read(BalSeq, RegW'(windows_before + window + 1));
      expect_read(BalIL1, expected[0]);
      expect_read(BalQL1, expected[1]);
      expect_read(BalIL5, expected[2]);
      expect_read(BalQL5, expected[3]);
    end
  endtask

  task automatic drain_reads();
    int wait_cycles;
    wait_cycles = 0;
    while ((read_jobs[0].size() + read_jobs[1].size() + in_flight[0].size() + in_flight[1].size()) > 0
           || read_open[0] || read_open[1]) begin
      if (wait_cycles > 100_000) begin
        fail("ring reads still open");
        break;
      end
      @(posedge clk);
      wait_cycles++;
    end
  endtask

  // Scenarios
  initial begin
    logic [RegW-1:0] rdata;
    logic err;
    int expected_lost;
    int expected_band_lost[2];
    logic [BlockW-1:0] first_switch;
    expected_lost = 0;
    expected_band_lost = '{0, 0};
    reg_bus.req = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "stream";
    $display("scenario %s, TickStart %h", scenario, TickStart);

    reset_both();

    case (scenario)
      "stream": begin
        // Reset values and access types
        expect_read(BalCtrl, 32'd10);
        expect_read(BalSeq, 32'd0);
        expect_read(BalIL1, 32'd0);
        expect_read(BalQL1, 32'd0);
        expect_read(BalIL5, 32'd0);
        expect_read(BalQL5, 32'd0);
        expect_read(WordLost, 32'd0);
        expect_write(BalCtrl, 32'd0, 4'b1111, 1'b1);
        expect_write(BalCtrl, 32'd21, 4'b1111, 1'b1);
        expect_write(BalCtrl, 32'd31, 4'b1111, 1'b1);
        expect_read(BalCtrl, 32'd10);
        expect_write(BalCtrl, 32'd3, 4'b0000, 1'b0);
        expect_read(BalCtrl, 32'd10);
        expect_write(BalCtrl, 32'h0000_0114, 4'b0001, 1'b0);
        expect_read(BalCtrl, 32'd20);
        expect_write(BalSeq, 32'd1, 4'b1111, 1'b1);
        expect_write(WordLost, 32'd1, 4'b1111, 1'b1);
        expect_read_err(RegBase + 'h1c);
        expect_read_err(RegBase + 'hc0);
        expect_read_err(RegBase + 'hfc);
        wait_blocks(3);
        check_balance(1);
        check_balance(3);
        wait_blocks(20);
      end
      "lost": begin
        wait_blocks(4);
        lose_word(2'b01);
        expected_lost++;
        expected_band_lost[0]++;
        wait_blocks(4);
        lose_word(2'b10);
        expected_lost++;
        expected_band_lost[1]++;
        wait_blocks(4);
        lose_word(2'b11);
        expected_lost++;
        wait_blocks(4);
        expect_read(WordLost, 32'h0001_0001);
      end
      "resets": begin
        wait_blocks(4);
        sample_reset();
        expected_lost++;
        wait_blocks(5);
        core_reset_then(1'b0, BalCtrl, '0, 32'd10, 1'b0, 4'b0000);
        wait_blocks(5);
        // A core reset soon after the sample-domain reset hides the backwards
        // tag, because the first word after the sample reset needs about 700
        // cycles to arrive. Later on, the core has seen it.
        sample_reset();
        if ($urandom_range(0, 1)) begin
          repeat ($urandom_range(0, 300)) @(posedge clk);
        end else begin
          repeat ($urandom_range(2000, 3000)) @(posedge clk);
          expected_lost++;
        end
        core_reset_then(1'b0, BalCtrl, '0, 32'd10, 1'b0, 4'b0000);
        wait_blocks(5);
        if (edge_offset.exists(1) && edge_offset.exists(0)) begin
          // Tick 0 follows the release position by the same delay in every run
          logic [TickW-1:0] delay0;
          logic [TickW-1:0] delay1;
          delay0 = edge_offset[0] - TickW'(smp_release_edge[0]);
          delay1 = edge_offset[1] - TickW'(smp_release_edge[1]);
          if (delay0 != delay1)
            fail($sformatf(
                 "tick 0 at %0d edges after release in run 0, %0d in run 1", delay0, delay1));
        end else begin
          fail("runs not both seen");
        end
      end
      "two_bit": begin
        // Writes that leave the width as it is, then both bands to two bits
        wait_blocks(2);
        width_access(1'b1, 0, OffWidth, 32'h0000_0001, 4'b0000);
        width_access(1'b1, 1, OffWidth, 32'hffff_fffe, 4'b1111);
        width_status(0);
        width_status(1);
        wait_blocks(3);
        width_write(0, 1'b1, 1'b0);
        width_write(1, 1'b1, 1'b0);
        width_status(0);
        width_status(1);
        wait_blocks(3);
        width_status(0);
        width_status(1);
        wait_blocks(12);
        expect_count("switches", switches, 2);
      end
      "width_switch": begin
        wait_blocks(3);
        // Two writes in one block, the last one applies and leaves band 1 as it is
        after_block();
        width_write(1, 1'b1, 1'b0);
        width_write(1, 1'b0, 1'b0);
        width_status(1);
        // Band 0 mid-block
        wait_word();
        wait_word();
        width_write(0, 1'b1, 1'b0);
        width_status(0);
        wait_blocks(3);
        width_status(0);
        // Band 1 in the cycle that completes a block
        width_write(1, 1'b1, 1'b0, 1);
        width_status(1);
        wait_blocks(6);
        width_status(1);
        expect_count("switches", switches, 2);
      end
      "width": begin
        // Reset values, then nothing completed since the core reset
        width_status(0);
        width_status(1);
        width_write(0, 1'b1, 1'b1);
        width_write(1, 1'b1, 1'b1);
        width_access(1'b1, 0, OffWidthStatus, 32'h1);
        width_access(1'b1, 1, OffStampLo, 32'h1);
        width_access(1'b1, 0, OffStampHi, 32'h1);
        expect_read_err(RegBase + 'h1c);
        expect_read_err(RegBase + 'h3c);
        expect_write(RegBase + 'h20, 32'h1, 4'b1111, 1'b1);
        expect_read_err(RegBase + 'h74);
        expect_read_err(RegBase + 'h7c);
        expect_read_err(RegBase + 'hb4);
        expect_read_err(RegBase + 'hbc);
        expect_read_err(RegBase + 'hc0);
        expect_read_err(RegBase + 'hfc);
        expect_read(BandPage + OffGainCfg, GainCfgReset);
        expect_read(BandPage + BandStride + OffGainCfg, GainCfgReset);
        wait_blocks(2);
        // First switch, then the spacing rule
        width_write(0, 1'b1, 1'b0);
        first_switch = ref_stamp[0];
        wait_blocks(2);
        width_write(0, 1'b0, 1'b1);
        width_write(0, 1'b1, 1'b1);
        width_status(0);
        // Time lost in the write's cycle, then before a block completes
        fork
          lose_word(2'b10);
          width_write(1, 1'b1, 1'b1, 2);
        join
        expected_lost++;
        expected_band_lost[1]++;
        width_write(1, 1'b1, 1'b1);
        width_status(1);
        wait_blocks(2);
        width_write(1, 1'b1, 1'b0);
        // 799 blocks after band 0's switch, the last completing in the write's cycle
        while (ref_gap(0) < SwitchSpacing - 1) @(posedge clk);
        width_status(0);
        width_write(0, 1'b0, 1'b1);
        width_write(0, 1'b0, 1'b1, 1);
        width_status(0);
        width_write(0, 1'b0, 1'b0);
        if (ref_stamp[0] != first_switch + 800)
          fail($sformatf("second switch stamped %h, first at %h", ref_stamp[0], first_switch));
        width_status(0);
        wait_blocks(3);
        width_status(0);
        width_write(0, 1'b1, 1'b1);
        expect_count("switches", switches, 3);
      end
      "width_lost": begin
        // A pending write takes force at the time lost
        wait_blocks(3);
        after_block();
        width_write(0, 1'b1, 1'b0);
        width_status(0);
        lose_word(2'b01);
        expected_lost++;
        expected_band_lost[0]++;
        while (time_lost_count < 1) @(posedge clk);
        width_status(0);
        wait_blocks(4);
        width_status(0);
        after_block();
        width_write(1, 1'b1, 1'b0);
        lose_word(2'b11);
        expected_lost++;
        while (time_lost_count < 2) @(posedge clk);
        width_status(1);
        wait_blocks(4);
        expect_count("switches", switches, 2);
      end
      "width_resets": begin
        wait_blocks(2);
        width_write(0, 1'b1, 1'b0);
        wait_blocks(3);
        // Core reset alone: a write in the first cycle after it is refused
        core_reset_then(1'b1, BandPage + OffWidth, 32'h1, '0, 1'b1);
        width_status(0);
        wait_blocks(3);
        core_reset_then(1'b0, BandPage + BandStride + OffGainCfg, '0, GainCfgReset, 1'b0);
        wait_blocks(3);
        core_reset_then(1'b0, BandPage + OffWidthStatus, '0, '0, 1'b0);
        wait_blocks(3);
        // Sample-domain reset alone with a write pending
        after_block();
        width_write(1, 1'b1, 1'b0);
        sample_reset();
        width_status(1);
        expected_lost++;
        repeat (8) @(posedge smp_clk);
        if (l1_gain !== GainReset || l5_gain !== GainReset)
          fail($sformatf("gain ports %h %h after a sample-domain reset", l1_gain, l5_gain));
        while (time_lost_count < 1) @(posedge clk);
        width_status(1);
        wait_blocks(5);
        width_status(1);
      end
      "wrap": begin
        wait_blocks(40);
        if (wraps_seen != 1) fail($sformatf("block number wrapped %0d times", wraps_seen));
      end
      default: begin
        fail($sformatf("unknown scenario %s", scenario));
      end
    endcase

    drain_reads();
    if (time_lost_count != expected_lost)
      fail($sformatf("time lost %0d times, expected %0d", time_lost_count, expected_lost));
    for (int band = 0; band < NumBands; band++) begin
      if (band_lost_count[band] != expected_band_lost[band])
        fail($sformatf(
             "band %0d lost %0d times, expected %0d",
             band,
             band_lost_count[band],
             expected_band_lost[band]
             ));
    end
    if (reads_checked < 16 * 10) fail($sformatf("only %0d ring reads checked", reads_checked));
    if (scenario != "stream" && scenario != "lost" && scenario != "resets" && scenario != "wrap"
        && scenario != "width" && two_bit_reads == 0) begin
      fail("no two-bit slot read");
    end
    $display(
        "%0d blocks, %0d words, %0d ring reads checked, %0d shared-ring conflicts, %0d time lost",
        blocks_done, words_done, reads_checked, conflicts, time_lost_count);
    $display("%0d two-bit reads, %0d switches, %0d WIDTH writes taken, %0d refused", two_bit_reads,
             switches, width_accepts, width_refusals);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "sample input test failed");
    end
    $finish;
  end

endmodule

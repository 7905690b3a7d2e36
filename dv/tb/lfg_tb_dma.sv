// DMA testbench: three producers, a register driver, the AXI memory model and
// a software reader, with a reference of every ring's reservation
module lfg_tb_dma;
  import lfg_pkg::*;
  import lfg_tb_dma_pkg::*;

  localparam int unsigned StageBeats = 64;
  localparam int unsigned QueueUnits = 8;
  localparam int unsigned BeatBytes = 16;
  localparam int unsigned EpochBeats = 2 + 2 * 96;
  localparam int unsigned EpochCycles = 450_000;
  localparam int unsigned SnapBeats = 17;
  localparam int unsigned AcqBeats = 2;
  localparam int unsigned RegTimeout = 64;

  // Clock, reset and watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 2_000_000;

  always #1 clk = ~clk;
  always @(posedge clk) cycle++;

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("watchdog: %0d cycles without finishing", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Interfaces and AXI wires
  lfg_rec_if rec_obs ();
  lfg_rec_if rec_snap ();
  lfg_rec_if rec_acq ();
  lfg_reg_if reg_bus ();

  logic [    AxiIdW-1:0] awid;
  logic [  AxiAddrW-1:0] awaddr;
  logic [   AxiLenW-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  awvalid;
  logic                  awready;
  logic [  AxiDataW-1:0] wdata;
  logic [AxiDataW/8-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [    AxiIdW-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready;
  logic [  NumRings-1:0] ring_published;
  logic [  NumRings-1:0] ring_threshold;
  logic [  NumRings-1:0] ring_dropped;
  logic [  NumRings-1:0] ring_axi_err;

  lfg_dma u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_obs       (rec_obs),
      .rec_snap      (rec_snap),
      .rec_acq       (rec_acq),
      .awid          (awid),
      .awaddr        (awaddr),
      .awlen         (awlen),
      .awsize        (awsize),
      .awburst       (awburst),
      .awcache       (awcache),
      .awprot        (awprot),
      .awvalid       (awvalid),
      .awready       (awready),
      .wdata         (wdata),
      .wstrb         (wstrb),
      .wlast         (wlast),
      .wvalid        (wvalid),
      .wready        (wready),
      .bid           (bid),
      .bresp         (bresp),
      .bvalid        (bvalid),
      .bready        (bready),
      .reg_bus       (reg_bus),
      .ring_published(ring_published),
      .ring_threshold(ring_threshold),
      .ring_dropped  (ring_dropped),
      .ring_axi_err  (ring_axi_err)
  );

  lfg_tb_axi_mem #(
      .AddrW(AxiAddrW),
      .DataW(AxiDataW),
      .IdW  (AxiIdW)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready)
  );

  lfg_tb_rec_src #(
      .Ring(0)
  ) u_src_obs (
      .clk  (clk),
      .rst_n(rst_n),
      .rec  (rec_obs)
  );

  lfg_tb_rec_src #(
      .Ring(1)
  ) u_src_snap (
      .clk  (clk),
      .rst_n(rst_n),
      .rec  (rec_snap)
  );

  lfg_tb_rec_src #(
      .Ring(2)
  ) u_src_acq (
      .clk  (clk),
      .rst_n(rst_n),
      .rec  (rec_acq)
  );

  // Error count and checks
  int unsigned failures = 0;

  function automatic void fail(input string message);
    failures++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Producer access by ring number
  function automatic void src_push(input int unsigned ring, input int unsigned beats);
    case (ring)
      0: void'(u_src_obs.push_unit(beats));
      1: void'(u_src_snap.push_unit(beats));
      default: void'(u_src_acq.push_unit(beats));
    endcase
  endfunction

  function automatic logic src_idle(input int unsigned ring);
    case (ring)
      0: return u_src_obs.idle();
      1: return u_src_snap.idle();
      default: return u_src_acq.idle();
    endcase
  endfunction

  function automatic int unsigned src_seq(input int unsigned ring);
    case (ring)
      0: return u_src_obs.current.seq;
      1: return u_src_snap.current.seq;
      default: return u_src_acq.current.seq;
    endcase
  endfunction

  function automatic int unsigned src_pushed(input int unsigned ring);
    case (ring)
      0: return u_src_obs.next_seq;
      1: return u_src_snap.next_seq;
      default: return u_src_acq.next_seq;
    endcase
  endfunction

  function automatic int unsigned src_own_drops(input int unsigned ring);
    case (ring)
      0: return u_src_obs.own_drops;
      1: return u_src_snap.own_drops;
      default: return u_src_acq.own_drops;
    endcase
  endfunction

  // Reference of each ring
  typedef struct {
    int unsigned     seq;
    int unsigned     beats;
    longint unsigned start;
    int unsigned     sent;
  } exp_unit_t;

  exp_unit_t       expected             [NumRings] [$];
  longint unsigned ref_base             [NumRings];
  longint unsigned ref_size             [NumRings];
  longint unsigned ref_rd               [NumRings];
  longint unsigned ref_res              [NumRings];
  longint unsigned ref_thr              [NumRings];
  bit              ref_en               [NumRings];
  bit              err_pending          [NumRings];
  int unsigned     offer_drops          [NumRings];
  int unsigned     err_drops            [NumRings];
  int unsigned     errors_expected      [NumRings];
  int unsigned     axi_err_seen         [NumRings];
  int unsigned     pub_count            [NumRings];
  int unsigned     thr_expected         [NumRings];
  int unsigned     thr_seen             [NumRings];
  int unsigned     consumed             [NumRings];
  int unsigned     accepted             [NumRings];
  int              staged_beats         [NumRings];
  int              staged_units         [NumRings];
  bit              offering             [NumRings];
  longint unsigned offer_rd             [NumRings];
  bit              offer_stable         [NumRings];
  bit              exact_staging = 1'b1;
  bit              reader_paused = 1'b0;
  int unsigned     consumed_seqs        [NumRings] [$];
  int unsigned     pushed_base          [NumRings];

  function automatic longint unsigned ring_used(input int unsigned ring, input longint unsigned rd);
    return (ref_res[ring] + ref_size[ring] - rd) % (ref_size[ring] == 0 ? 1 : ref_size[ring]);
  endfunction

  function automatic bit ring_fits(input int unsigned ring, input int unsigned beats,
                                   input longint unsigned rd);
    if (ref_size[ring] == 0) begin
      return 1'b0;
    end
    return ring_used(ring, rd) + beats * BeatBytes + BeatBytes <= ref_size[ring];
  endfunction

  function automatic void reset_reference();
    for (int ring = 0; ring < NumRings; ring++) begin
      expected[ring].delete();
      ref_base[ring] = 0;
      ref_size[ring] = 0;
      ref_rd[ring] = 0;
      ref_res[ring] = 0;
      ref_thr[ring] = 0;
      ref_en[ring] = 1'b0;
      err_pending[ring] = 1'b0;
      pub_count[ring] = 0;
      staged_beats[ring] = 0;
      staged_units[ring] = 0;
      offering[ring] = 1'b0;
    end
  endfunction

  // Admission, checked against the reference bounds
  function automatic void check_answer(input int unsigned ring, input logic accept,
                                       input int unsigned beats);
    int unsigned seq;
    bit may;
    bit must;
    seq = src_seq(ring);
    may = ring_fits(ring, beats, ref_rd[ring]) && (ref_en[ring] || err_pending[ring]);
    must = ring_fits(ring, beats, offer_rd[ring]) && ref_en[ring] && offer_stable[ring] &&
        !err_pending[ring];
    if (ring != RING_OBS) begin
      may = may && beats <= StageBeats;
      must = must && exact_staging && (staged_beats[ring] + beats <= StageBeats) &&
          (staged_units[ring] < QueueUnits);
    end
    if (accept && !may) begin
      fail($sformatf("ring %0d accepted unit %0d of %0d beats without room", ring, seq, beats));
    end
    if (!accept && must) begin
      fail($sformatf("ring %0d dropped unit %0d of %0d beats with room", ring, seq, beats));
    end
    if (accept && err_pending[ring]) begin
      // Accepted before the error was taken, so the error drops it
      err_drops[ring]++;
    end else if (accept) begin
      exp_unit_t unit;
      unit.seq   = seq;
      unit.beats = beats;
      unit.start = ref_res[ring];
      unit.sent  = 0;
      expected[ring].push_back(unit);
      ref_res[ring] = (ref_res[ring] + beats * BeatBytes) % ref_size[ring];
      staged_beats[ring] += beats;
      staged_units[ring]++;
      accepted[ring]++;
    end else begin
      offer_drops[ring]++;
    end
  endfunction

  function automatic int find_unit(input int unsigned ring, input int unsigned seq);
    for (int index = 0; index < expected[ring].size(); index++) begin
      if (expected[ring][index].seq == seq) begin
        return index;
      end
    end
    return -1;
  endfunction

  // An error response drops the failing unit and every later one
  function automatic void take_error(input int unsigned ring, input int unsigned seq);
    int index;
    if (err_pending[ring]) begin
      return;
    end
    index = find_unit(ring, seq);
    if (index < 0) begin
      return;
    end
    if (index < pub_count[ring]) begin
      fail($sformatf("ring %0d error on unit %0d that is already published", ring, seq));
      return;
    end
    err_pending[ring] = 1'b1;
    errors_expected[ring]++;
    $display("cycle %0d: error response on ring %0d unit %0d", cycle, ring, seq);
    ref_res[ring] = expected[ring][index].start;
    while (expected[ring].size() > index) begin
      err_drops[ring]++;
      void'(expected[ring].pop_back());
    end
    exact_staging = 1'b0;
  endfunction

  function automatic int ring_of_addr(input longint unsigned addr);
    for (int ring = 0; ring < NumRings; ring++) begin
      if (ref_size[ring] != 0 && addr >= ref_base[ring] &&
          addr < ref_base[ring] + ref_size[ring]) begin
        return ring;
      end
    end
    return -1;
  endfunction

  function automatic bit unit_in_memory(input int unsigned ring, input exp_unit_t unit);
    return unit_at(ring, unit, ref_base[ring], ref_size[ring]);
  endfunction

  function automatic bit unit_at(input int unsigned ring, input exp_unit_t unit,
                                 input longint unsigned base, input longint unsigned size);
    for (int beat = 0; beat < unit.beats; beat++) begin
      longint unsigned addr;
      logic [AxiDataW-1:0] word;
      addr = base + (unit.start + beat * BeatBytes) % size;
      word = u_mem.read_beat(addr);
      if (word !== beat_word(ring, unit.seq, beat, unit.beats)) begin
        fail($sformatf(
             "ring %0d unit %0d beat %0d at 0x%0h: expected %h, memory %h",
             ring,
             unit.seq,
             beat,
             addr,
             beat_word(
                 ring, unit.seq, beat, unit.beats
             ),
             word
             ));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  typedef struct {
    int unsigned     ring;
    longint unsigned addr;
    int unsigned     beats;
  } aw_t;

  aw_t aw_order[$];

  // Monitors
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_order.delete();
    end else begin
      // Offers and answers
      for (int ring = 0; ring < NumRings; ring++) begin
        logic valid;
        logic ready;
        logic accept;
        int unsigned beats;
        case (ring)
          0: begin
            valid  = rec_obs.unit_valid;
            ready  = rec_obs.unit_ready;
            accept = rec_obs.unit_accept;
            beats  = rec_obs.unit_beats;
          end
          1: begin
            valid  = rec_snap.unit_valid;
            ready  = rec_snap.unit_ready;
            accept = rec_snap.unit_accept;
            beats  = rec_snap.unit_beats;
          end
          default: begin
            valid  = rec_acq.unit_valid;
            ready  = rec_acq.unit_ready;
            accept = rec_acq.unit_accept;
            beats  = rec_acq.unit_beats;
          end
        endcase
        if (valid && !offering[ring]) begin
          offering[ring] = 1'b1;
          offer_rd[ring] = ref_rd[ring];
          offer_stable[ring] = 1'b1;
        end
        if (valid && ready) begin
          check_answer(ring, accept, beats);
          offering[ring] = 1'b0;
        end
      end

      // Address channel: every burst inside one ring, within its end
      if (awvalid && awready) begin
        aw_t aw;
        int  ring;
        aw.addr = awaddr;
        aw.beats = awlen + 1;
        ring = ring_of_addr(aw.addr);
        if (ring < 0) begin
          fail($sformatf("burst at 0x%0h outside every ring", aw.addr));
          aw.ring = 0;
        end else begin
          aw.ring = ring;
          if (aw.addr + aw.beats * BeatBytes > ref_base[ring] + ref_size[ring]) begin
            fail($sformatf(
                 "burst at 0x%0h of %0d beats passes the end of ring %0d", aw.addr, aw.beats, ring
                 ));
          end
        end
        if (aw.beats > 16) begin
          fail($sformatf("burst at 0x%0h has %0d beats", aw.addr, aw.beats));
        end
        aw_order.push_back(aw);
      end

      // Data channel
      if (wvalid && wready) begin
        int unsigned ring;
        int index;
        ring  = word_ring(wdata);
        index = find_unit(ring, word_seq(wdata));
        if (index >= 0) begin
          expected[ring][index].sent++;
          staged_beats[ring]--;
          if (expected[ring][index].sent == expected[ring][index].beats) begin
            staged_units[ring]--;
          end
        end
      end

      // Responses
      if (bvalid && bready) begin
        aw_t aw;
        if (aw_order.size() == 0) begin
          fail("response without a burst");
        end else begin
          aw = aw_order.pop_front();
          if (bresp != 2'b00) begin
            logic [AxiDataW-1:0] first;
            first = u_mem.read_beat(aw.addr);
            take_error(word_ring(first), word_seq(first));
          end
        end
      end

      // Interrupt pulses
      for (int ring = 0; ring < NumRings; ring++) begin
        if (ring_published[ring]) begin
          if (pub_count[ring] >= expected[ring].size()) begin
            fail($sformatf("ring %0d published with no unit waiting", ring));
          end else begin
            exp_unit_t unit;
            longint unsigned fill;
            unit = expected[ring][pub_count[ring]];
            void'(unit_in_memory(ring, unit));
            pub_count[ring]++;
            fill = (unit.start + unit.beats * BeatBytes + ref_size[ring] - ref_rd[ring]) %
                ref_size[ring];
            if (ref_thr[ring] != 0 && fill >= ref_thr[ring]) begin
              thr_expected[ring]++;
            end
          end
        end
        if (ring_threshold[ring]) begin
          thr_seen[ring]++;
        end
        if (ring_axi_err[ring]) begin
          axi_err_seen[ring]++;
        end
      end
    end
  end

  // Register bus driver, one access at a time
  semaphore reg_lock = new(1);

  // The bus is driven and sampled on the falling edge, clear of the DUT's edge
  task automatic reg_access(input logic write, input int unsigned addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int unsigned waited;
    reg_lock.get(1);
    if (clk) begin
      @(negedge clk);
    end
    reg_bus.req   <= 1'b1;
    reg_bus.write <= write;
    reg_bus.addr  <= addr[ApbAddrW-1:0];
    reg_bus.wdata <= data;
    reg_bus.wstrb <= strb;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > RegTimeout) begin
        fail($sformatf("register access at 0x%0h not answered", addr));
        break;
      end
    end while (!reg_bus.ack);
    rdata = reg_bus.rdata;
    err   = reg_bus.err;
    reg_bus.req <= 1'b0;
    // Let the request fall before the next access can raise it again
    @(posedge clk);
    reg_lock.put(1);
  endtask

  task automatic reg_write(input int unsigned addr, input logic [31:0] data,
                           input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b1, addr, data, 4'hf, rdata, err);
    if (err !== expect_err) begin
      fail($sformatf("write 0x%0h to 0x%0h answered err %0b", data, addr, err));
    end
  endtask

  task automatic reg_read(input int unsigned addr, output logic [31:0] data);
    logic err;
    reg_access(1'b0, addr, '0, 4'h0, data, err);
    if (err !== 1'b0) begin
      fail($sformatf("read of 0x%0h answered err", addr));
    end
  endtask

  // Ring set-up through the registers
  task automatic ring_setup(input int unsigned ring, input longint unsigned base,
                            input longint unsigned size, input longint unsigned threshold);
    reader_lock.get(1);
    ref_en[ring] = 1'b0;
    reg_write(ring_reg(ring, RegCtrl), 0);
    reg_write(ring_reg(ring, RegBaseLo), base[31:0]);
    reg_write(ring_reg(ring, RegBaseHi), 32'(base >> 32));
    reg_write(ring_reg(ring, RegSize), 32'(size));
    reg_write(ring_reg(ring, RegThreshold), 32'(threshold));
    ref_base[ring] = base;
    ref_size[ring] = size;
    ref_rd[ring]   = 0;
    ref_res[ring]  = 0;
    ref_thr[ring]  = threshold;
    reg_write(ring_reg(ring, RegCtrl), 1);
    ref_en[ring] = 1'b1;
    offer_stable[ring] = 1'b0;
    reader_lock.put(1);
  endtask

  semaphore reader_lock = new(1);

  // Software reader: takes every published unit and moves RD_PTR past it
  task automatic consume(input int unsigned ring);
    reader_lock.get(1);
    consume_ring(ring);
    reader_lock.put(1);
  endtask

  task automatic consume_ring(input int unsigned ring);
    logic [31:0] wr;
    longint unsigned rd;
    if (ref_size[ring] == 0) begin
      return;
    end
    reg_read(ring_reg(ring, RegWrPtr), wr);
    rd = ref_rd[ring];
    while (rd != longint'(wr)) begin
      exp_unit_t unit;
      longint unsigned used;
      if (expected[ring].size() == 0 || pub_count[ring] == 0) begin
        fail($sformatf(
             "ring %0d WR_PTR 0x%0h ahead of every published unit (rd 0x%0h)", ring, wr, rd));
        return;
      end
      unit = expected[ring][0];
      used = (longint'(wr) + ref_size[ring] - rd) % ref_size[ring];
      if (unit.start != rd || unit.beats * BeatBytes > used) begin
        fail($sformatf(
             "ring %0d unit %0d at 0x%0h of %0d beats not whole below WR_PTR 0x%0h",
             ring,
             unit.seq,
             unit.start,
             unit.beats,
             wr
             ));
        return;
      end
      void'(unit_in_memory(ring, unit));
      consumed_seqs[ring].push_back(unit.seq);
      void'(expected[ring].pop_front());
      pub_count[ring]--;
      consumed[ring]++;
      rd = (rd + unit.beats * BeatBytes) % ref_size[ring];
    end
    if (rd != ref_rd[ring]) begin
      reg_write(ring_reg(ring, RegRdPtr), 32'(rd));
      ref_rd[ring] = rd;
    end
  endtask

  bit reader_running = 1'b0;
  bit recovery_running = 1'b0;

  task automatic reader(input int unsigned min_gap, input int unsigned max_gap);
    if (reader_running) begin
      return;
    end
    reader_running = 1'b1;
    forever begin
      repeat ($urandom_range(max_gap, min_gap)) @(posedge clk);
      if (rst_n && !reader_paused) begin
        for (int ring = 0; ring < NumRings; ring++) begin
          consume(ring);
        end
      end
    end
  endtask

  // Recovery after an error response: check the stopped ring and restart it
  task automatic recover(input int unsigned ring);
    logic [31:0] value;
    while (axi_err_seen[ring] != errors_expected[ring]) @(posedge clk);
    repeat (4) @(posedge clk);
    reg_read(ring_reg(ring, RegStatus), value);
    if (value[1:0] != 2'b10 || value[31:16] != 0) begin
      fail($sformatf("ring %0d STATUS 0x%0h after an error response", ring, value));
    end
    reg_read(ring_reg(ring, RegCtrl), value);
    if (value[0] != 1'b0) begin
      fail($sformatf("ring %0d still enabled after an error response", ring));
    end
    reg_read(ring_reg(ring, RegWrPtr), value);
    if (longint'(value) != ref_res[ring]) begin
      fail($sformatf(
           "ring %0d WR_PTR 0x%0h after an error, expected 0x%0h", ring, value, ref_res[ring]));
    end
    repeat ($urandom_range(200)) @(posedge clk);
    reg_write(ring_reg(ring, RegCtrl), 1);
    ref_en[ring] = 1'b1;
    offer_stable[ring] = 1'b0;
    err_pending[ring] = 1'b0;
  endtask

  task automatic recovery_loop();
    if (recovery_running) begin
      return;
    end
    recovery_running = 1'b1;
    fork
      recover_forever(0);
      recover_forever(1);
      recover_forever(2);
    join_none
  endtask

  task automatic recover_forever(input int unsigned ring);
    forever begin
      while (!err_pending[ring]) @(posedge clk);
      recover(ring);
    end
  endtask

  // Random units on one ring
  task automatic random_units(input int unsigned ring, input int unsigned count,
                              input int unsigned max_gap);
    for (int unit = 0; unit < count; unit++) begin
      int unsigned beats;
      repeat ($urandom_range(max_gap)) @(posedge clk);
      case (ring)
        0: beats = ($urandom_range(3) == 0) ? EpochBeats : $urandom_range(2 * 96 + 2, 1);
        1: beats = ($urandom_range(5) == 0) ? $urandom_range(80, 1) : SnapBeats;
        default: beats = ($urandom_range(5) == 0) ? $urandom_range(70, 1) : AcqBeats;
      endcase
      src_push(ring, beats);
    end
  endtask

  // Wait until every producer is idle and the reader has taken every unit
  task automatic drain(input longint unsigned limit);
    longint unsigned start;
    start = cycle;
    forever begin
      bit done;
      done = 1'b1;
      for (int ring = 0; ring < NumRings; ring++) begin
        if (!src_idle(ring) || expected[ring].size() != 0) begin
          done = 1'b0;
        end
      end
      if (done) begin
        break;
      end
      if (cycle - start > limit) begin
        for (int ring = 0; ring < NumRings; ring++) begin
          fail($sformatf(
               "ring %0d not drained: %0d units waiting, producer idle %0b",
               ring,
               expected[ring].size(),
               src_idle(
                   ring
               )
               ));
        end
        break;
      end
      repeat (500) @(posedge clk);
      for (int ring = 0; ring < NumRings; ring++) begin
        consume(ring);
      end
    end
  endtask

  // Final counters against the reference
  task automatic final_checks();
    logic [31:0] value;
    repeat (20) @(posedge clk);
    for (int ring = 0; ring < NumRings; ring++) begin
      reg_read(ring_reg(ring, RegDrops), value);
      if (value != offer_drops[ring] + err_drops[ring]) begin
        fail($sformatf(
             "ring %0d DROPS %0d, expected %0d (%0d at the offer, %0d by errors)",
             ring,
             value,
             offer_drops[ring] + err_drops[ring],
             offer_drops[ring],
             err_drops[ring]
             ));
      end
      reg_read(ring_reg(ring, RegStatus), value);
      if (value[31:16] != 0) begin
        fail($sformatf("ring %0d STATUS shows %0d units in flight at the end", ring, value[31:16]));
      end
      reg_read(ring_reg(ring, RegFill), value);
      if (value != 0) begin
        fail($sformatf("ring %0d FILL %0d after draining", ring, value));
      end
      if (axi_err_seen[ring] != errors_expected[ring]) begin
        fail($sformatf(
             "ring %0d raised %0d error pulses, expected %0d",
             ring,
             axi_err_seen[ring],
             errors_expected[ring]
             ));
      end
      if (thr_seen[ring] != thr_expected[ring]) begin
        fail($sformatf(
             "ring %0d raised %0d threshold pulses, expected %0d",
             ring,
             thr_seen[ring],
             thr_expected[ring]
             ));
      end
      $display("ring %0d: %0d accepted, %0d read back, %0d dropped at the offer, %0d by errors",
               ring, accepted[ring], consumed[ring], offer_drops[ring], err_drops[ring]);
    end
  endtask

  // Each pushed unit is read back once or counted once as a drop
  function automatic void check_accounting(input int unsigned ring);
    int unsigned total;
    total = consumed[ring] + offer_drops[ring] + err_drops[ring] + src_own_drops(ring);
    if (total != src_pushed(ring) - pushed_base[ring]) begin
      fail($sformatf(
           "ring %0d: %0d units pushed, %0d read back or counted",
           ring,
           src_pushed(
               ring
           ) - pushed_base[ring],
           total
           ));
    end
    for (int index = 1; index < consumed_seqs[ring].size(); index++) begin
      if (consumed_seqs[ring][index] <= consumed_seqs[ring][index-1]) begin
        fail($sformatf(
             "ring %0d read unit %0d after unit %0d",
             ring,
             consumed_seqs[ring][index],
             consumed_seqs[ring][index-1]
             ));
      end
    end
  endfunction

  // Page-straddling bases far apart
  function automatic longint unsigned ring_base(input int unsigned ring);
    longint unsigned page;
    page = 64'h0000_0010_0000_0000 + longint'(ring) * 64'h0000_0001_0000_0000;
    return page + 64'(4096 - 16 * $urandom_range(255, 1));
  endfunction

  // Scenarios
  task automatic run_random(input int unsigned unit_count, input bit small_rings, input bit inject);
    longint unsigned sizes[NumRings];
    if (small_rings) begin
      sizes[0] = 16 * $urandom_range(1024, 260);
      sizes[1] = 16 * $urandom_range(120, 20);
      sizes[2] = 16 * $urandom_range(24, 4);
    end else begin
      sizes[0] = 16 * $urandom_range(4096, 600);
      sizes[1] = 16 * $urandom_range(512, 100);
      sizes[2] = 16 * $urandom_range(256, 16);
    end
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_setup(ring, ring_base(ring), sizes[ring], 0);
    end
    u_mem.set_backpressure($urandom_range(100, 30), $urandom_range(100, 30), $urandom_range(20));
    u_src_obs.beat_pct = $urandom_range(100, 50);
    recovery_loop();
    fork
      reader(50, 3000);
    join_none
    fork
      random_units(0, unit_count / 4, 2000);
      random_units(1, unit_count, 400);
      random_units(2, unit_count, 300);
      if (inject) begin
        for (int shot = 0; shot < 4; shot++) begin
          repeat ($urandom_range(40_000, 10_000)) @(posedge clk);
          u_mem.error_on_burst(u_mem.bursts_seen() + $urandom_range(6, 1));
        end
      end
    join
    drain(400_000);
  endtask

  task automatic run_error_directed();
    longint unsigned base;
    base = ring_base(0);
    ring_setup(0, base, 16 * 1000, 0);
    ring_setup(1, ring_base(1), 16 * 256, 0);
    ring_setup(2, ring_base(2), 16 * 64, 0);
    u_mem.set_backpressure(80, 80, 8);
    recovery_loop();
    fork
      reader(100, 2000);
    join_none
    for (int shot = 0; shot < 3; shot++) begin
      // An error on a burst in the middle of an epoch
      src_push(0, EpochBeats);
      src_push(0, EpochBeats);
      while (!(u_src_obs.streaming() && u_src_obs.beat > 40 + 30 * shot)) @(posedge clk);
      u_mem.error_on_burst(u_mem.bursts_seen() + 1);
      src_push(0, EpochBeats);
      while (errors_expected[0] + errors_expected[1] + errors_expected[2] <= shot) @(posedge clk);
      while (err_pending[0] || err_pending[1] || err_pending[2]) @(posedge clk);
      drain(200_000);

      // The rewound ring takes exactly five epochs again, and not a sixth
      reader_paused = 1'b1;
      repeat (6) src_push(0, EpochBeats);
      while (!src_idle(0)) @(posedge clk);
      if (consumed[0] + pub_count[0] + offer_drops[0] == 0) begin
        fail("no epoch taken after recovery");
      end
      reader_paused = 1'b0;
      drain(200_000);
    end
    if (errors_expected[0] == 0) begin
      fail("no error response landed on the observable ring");
    end

    // An error on the first of several short units in flight drops all of them
    begin
      int unsigned drops_before;
      drops_before = err_drops[2];
      u_mem.set_backpressure(100, 100, 60);
      u_mem.error_on_burst(u_mem.bursts_seen());
      repeat (6) src_push(2, AcqBeats);
      while (errors_expected[2] == 0) @(posedge clk);
      while (err_pending[2]) @(posedge clk);
      drain(200_000);
      if (err_drops[2] - drops_before < 2) begin
        fail($sformatf("error dropped %0d units, expected several", err_drops[2] - drops_before));
      end
      u_mem.set_backpressure(80, 80, 8);
    end
  endtask

  task automatic run_threshold();
    logic [31:0] value;
    reader_paused = 1'b1;
    // Thresholds equal to the fill after two epochs, three snapshots and four results
    ring_setup(0, ring_base(0), 16 * 2048, 16 * 2 * EpochBeats);
    ring_setup(1, ring_base(1), 16 * 256, 16 * 3 * SnapBeats);
    ring_setup(2, ring_base(2), 16 * 64, 16 * 4 * AcqBeats);
    u_mem.set_backpressure(70, 70, 4);
    for (int round = 0; round < 2; round++) begin
      for (int unit = 0; unit < 8; unit++) begin
        src_push(0, EpochBeats);
        src_push(1, SnapBeats);
        src_push(2, AcqBeats);
      end
      while (!(src_idle(0) && src_idle(1) && src_idle(2))) @(posedge clk);
      repeat (3000) @(posedge clk);
      for (int ring = 0; ring < NumRings; ring++) begin
        reg_read(ring_reg(ring, RegFill), value);
        if (thr_seen[ring] != thr_expected[ring]) begin
          fail($sformatf(
               "ring %0d: %0d threshold pulses, expected %0d at fill %0d",
               ring,
               thr_seen[ring],
               thr_expected[ring],
               value
               ));
        end
        consume(ring);
      end
    end
    if (thr_expected[0] == 0 || thr_expected[1] == 0 || thr_expected[2] == 0) begin
      fail("a ring never reached its threshold");
    end
    reader_paused = 1'b0;
  endtask

  // Wait for the observable ring's answer to the offer now being made
  task automatic wait_obs_answer(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!rec_obs.unit_valid) begin
      @(posedge clk);
      if (++waited > limit) begin
        fail("observable unit not offered");
        return;
      end
    end
    while (offering[RING_OBS] || rec_obs.unit_valid) begin
      @(posedge clk);
      if (++waited > limit) begin
        fail("observable unit not answered");
        return;
      end
    end
  endtask

  // An observable answer held back by eight waiting units keeps the read
  // pointer of its second cycle, and a read pointer written during the hold
  // is seen by the next offer only
  task automatic run_held_answer();
    int unsigned queued;
    int unsigned big;
    int unsigned drops_before;
    int unsigned accepted_before;
    reader_paused = 1'b1;
    ring_setup(RING_OBS, ring_base(RING_OBS), 16 * 64, 0);

    // Units taken while the memory accepts nothing, until an answer is held
    u_mem.stall(100_000);
    queued = 0;
    forever begin
      src_push(RING_OBS, 1);
      repeat (40) @(posedge clk);
      if (offering[RING_OBS] || rec_obs.unit_valid || queued > 16) break;
      queued++;
    end
    u_mem.stall(0);
    if (queued < QueueUnits || queued > 16) begin
      fail($sformatf("observable answer held after %0d waiting units", queued));
    end
    wait_obs_answer(20_000);
    drain(200_000);

    // 40 published beats, then the waiting units, then an offer that fits
    // only without those 40 beats
    repeat (4) src_push(RING_OBS, 10);
    while (!src_idle(RING_OBS) || pub_count[RING_OBS] != 4) @(posedge clk);
    u_mem.stall(100_000);
    repeat (queued) src_push(RING_OBS, 1);
    big = 64 - 40 - queued;
    src_push(RING_OBS, big);
    while (!(rec_obs.unit_valid && rec_obs.unit_beats == big)) @(posedge clk);
    drops_before = offer_drops[RING_OBS];
    accepted_before = accepted[RING_OBS];
    repeat (40) @(posedge clk);
    if (!offering[RING_OBS]) begin
      fail("observable offer not held");
    end
    consume(RING_OBS);
    repeat (40) @(posedge clk);
    u_mem.stall(0);
    wait_obs_answer(20_000);
    if (offer_drops[RING_OBS] != drops_before + 1 || accepted[RING_OBS] != accepted_before) begin
      fail($sformatf(
           "held unit of %0d beats accepted with the read pointer written after its offer", big));
    end

    // The next offer sees the new read pointer
    src_push(RING_OBS, big);
    wait_obs_answer(20_000);
    if (accepted[RING_OBS] != accepted_before + 1) begin
      fail($sformatf("unit of %0d beats dropped after the read pointer moved", big));
    end
    reader_paused = 1'b0;
    drain(200_000);
  endtask

  task automatic run_stall(input longint unsigned stall_cycles, input int unsigned epochs,
                           input longint unsigned size, input bit expect_drops);
    ring_setup(0, ring_base(0), size, 0);
    u_mem.set_backpressure(90, 90, 6);
    // The measurement unit holds five finished epochs besides the three open ones
    u_src_obs.capacity = EpochSlots - 3;
    fork
      reader(2000, 8000);
    join_none
    for (int epoch = 0; epoch < epochs; epoch++) begin
      if (epoch == 2) begin
        fork
          begin
            repeat (EpochCycles / 2) @(posedge clk);
            $display("stall of %0d cycles from cycle %0d", stall_cycles, cycle);
            if (expect_drops) begin
              reader_paused = 1'b1;
            end
            u_mem.stall(stall_cycles);
            repeat (stall_cycles + 50_000) @(posedge clk);
            reader_paused = 1'b0;
          end
        join_none
      end
      src_push(0, EpochBeats);
      repeat (EpochCycles) @(posedge clk);
    end
    drain(400_000);
    if (!expect_drops && (offer_drops[0] != 0 || u_src_obs.own_drops != 0)) begin
      fail($sformatf(
           "stall dropped %0d epochs at the DMA and %0d before it",
           offer_drops[0],
           u_src_obs.own_drops
           ));
    end
    if (expect_drops && (offer_drops[0] == 0 || u_src_obs.own_drops == 0)) begin
      fail($sformatf(
           "long stall dropped %0d epochs at the DMA and %0d before it",
           offer_drops[0],
           u_src_obs.own_drops
           ));
    end
    $display("stall: %0d epochs pushed, %0d dropped before the DMA", u_src_obs.next_seq,
             u_src_obs.own_drops);
  endtask

  // Reset points in mid-traffic
  typedef enum {
    RESET_ANYWHERE,
    RESET_AFTER_ADDRESS,
    RESET_INSIDE_DATA,
    RESET_AFTER_DATA
  } reset_point_e;

  typedef struct {
    int unsigned     ring;
    exp_unit_t       unit;
    longint unsigned base;
    longint unsigned size;
  } kept_unit_t;

  // Let traffic run, then stop the memory at the point
  task automatic reach_point(input reset_point_e point);
    if (point == RESET_ANYWHERE) begin
      repeat ($urandom_range(60_000, 20_000)) @(posedge clk);
      return;
    end
    repeat ($urandom_range(40_000, 10_000)) @(posedge clk);
    case (point)
      RESET_AFTER_ADDRESS: u_mem.hold_after_address();
      RESET_INSIDE_DATA: u_mem.hold_inside_data();
      default: u_mem.hold_after_data();
    endcase
    while (!u_mem.held) @(posedge clk);
    // The DMA keeps admitting and staging units behind the stopped bus
    repeat ($urandom_range(200, 20)) @(posedge clk);
  endtask

  task automatic reset_in_traffic(input reset_point_e point, input bit small_rings);
    logic            [AxiDataW-1:0] untouched       [$];
    longint unsigned                untouched_addr  [$];
    kept_unit_t                     kept            [$];
    int unsigned                    bursts_at_reset;
    logic            [        31:0] value;
    logic                           err;

    fork
      run_random(200, small_rings, 1'b0);
      reach_point(point);
    join_any
    disable fork;
    reader_running   = 1'b0;
    recovery_running = 1'b0;

    // The bus must stand where the point says
    $display(
        "reset %s at cycle %0d: %0d bursts awaiting data, head %0d of %0d beats, %0d responses owed",
        point.name(), cycle, u_mem.bursts_awaiting_data(), u_mem.head_beats_taken(),
        u_mem.head_beats(), u_mem.responses_owed());
    case (point)
      RESET_AFTER_ADDRESS: begin
        if (!u_mem.held || u_mem.bursts_awaiting_data() == 0 || u_mem.head_beats_taken() != 0) begin
          fail("reset point not reached: no address without data");
        end
      end
      RESET_INSIDE_DATA: begin
        if (!u_mem.held || u_mem.head_beats_taken() == 0 ||
            u_mem.head_beats_taken() >= u_mem.head_beats()) begin
          fail("reset point not reached: no burst part sent");
        end
      end
      RESET_AFTER_DATA: begin
        if (!u_mem.held || u_mem.responses_owed() == 0) begin
          fail("reset point not reached: no response outstanding");
        end
      end
      default: ;
    endcase

    // Beats of the head burst that the memory has not taken, and every unit
    // published and not yet read. The memory can take beats until the edge
    // before the reset, so they are read in the reset's own cycle.
    @(negedge clk);
    for (int beat = u_mem.head_beats_taken(); beat < u_mem.head_beats(); beat++) begin
      longint unsigned addr;
      addr = u_mem.head_address() + beat * BeatBytes;
      untouched_addr.push_back(addr);
      untouched.push_back(u_mem.read_beat(addr));
    end
    for (int ring = 0; ring < NumRings; ring++) begin
      for (int index = 0; index < pub_count[ring]; index++) begin
        kept.push_back('{ring, expected[ring][index], ref_base[ring], ref_size[ring]});
      end
    end
    rst_n = 1'b0;
    reg_lock = new(1);
    reader_lock = new(1);
    reg_bus.req <= 1'b0;
    u_src_obs.clear();
    u_src_snap.clear();
    u_src_acq.clear();
    reset_reference();

    // Counters restart from zero with the reset
    for (int ring = 0; ring < NumRings; ring++) begin
      offer_drops[ring] = 0;
      err_drops[ring] = 0;
      errors_expected[ring] = 0;
      axi_err_seen[ring] = 0;
      thr_expected[ring] = 0;
      thr_seen[ring] = 0;
      consumed[ring] = 0;
      accepted[ring] = 0;
      consumed_seqs[ring].delete();
      pushed_base[ring] = src_pushed(ring);
    end

    // An address offered before the reset can still be taken on its first edge
    repeat (2) @(posedge clk);
    bursts_at_reset = u_mem.bursts_seen();
    repeat (10) begin
      @(posedge clk);
      if (awvalid || wvalid || bready || rec_obs.unit_ready || rec_snap.unit_ready ||
          rec_acq.unit_ready || rec_obs.beat_ready || reg_bus.ack) begin
        fail("a port is open while in reset");
      end
    end
    @(negedge clk);
    rst_n = 1'b1;

    // An offer and a register access in the first cycle after reset
    u_src_snap.offer_now(SnapBeats);
    reg_access(1'b0, ring_reg(0, RegSize), '0, 4'h0, value, err);
    if (err !== 1'b0 || value !== 32'h0) begin
      fail($sformatf("first access after reset read 0x%0h err %0b", value, err));
    end

    // Every ring register reads its reset value, apart from the one drop
    for (int ring = 0; ring < NumRings; ring++) begin
      for (int offset = RegBaseLo; offset <= RegFill; offset += 4) begin
        logic [31:0] expect_value;
        expect_value = (offset == RegDrops) ? offer_drops[ring] : 0;
        reg_access(1'b0, ring_reg(ring, offset), '0, 4'h0, value, err);
        if (err !== 1'b0 || value !== expect_value) begin
          fail($sformatf(
               "ring %0d register 0x%02h read 0x%0h err %0b after reset, expected 0x%0h",
               ring,
               offset,
               value,
               err,
               expect_value
               ));
        end
      end
    end
    if (offer_drops[RING_SNAP] != 1 || !src_idle(RING_SNAP)) begin
      fail("the offer in the first cycle after reset was not answered as a drop");
    end

    // Nothing written since the reset, and memory as the reset left it
    if (u_mem.bursts_seen() != bursts_at_reset) begin
      fail($sformatf(
           "%0d bursts after the reset with every ring disabled",
           u_mem.bursts_seen() - bursts_at_reset
           ));
    end
    foreach (untouched[beat]) begin
      if (u_mem.read_beat(untouched_addr[beat]) !== untouched[beat]) begin
        fail($sformatf("abandoned beat at 0x%0h changed", untouched_addr[beat]));
      end
    end
    foreach (kept[index]) begin
      void'(unit_at(kept[index].ring, kept[index].unit, kept[index].base, kept[index].size));
    end
    $display("reset %s: %0d published units kept, %0d untaken beats unchanged", point.name(),
             kept.size(), untouched.size());
  endtask

  task automatic run_reset();
    reset_in_traffic(RESET_ANYWHERE, 1'b0);
    reset_in_traffic(RESET_AFTER_ADDRESS, 1'b1);
    reset_in_traffic(RESET_INSIDE_DATA, 1'b0);
    reset_in_traffic(RESET_AFTER_DATA, 1'b1);
    run_random(200, 1'b1, 1'b0);
  endtask

  // Accesses that must answer PSLVERR, the first of them right after reset
  task automatic check_reset_values();
    logic [31:0] value;
    logic err;
    reg_access(1'b0, ring_reg(3, RegSize), '0, 4'h0, value, err);
    if (!err) begin
      fail("ring 3 answered without error");
    end
    reg_access(1'b1, ring_reg(0, RegWrPtr), 32'h40, 4'hf, value, err);
    if (!err) begin
      fail("write to WR_PTR answered without error");
    end
    reg_access(1'b1, ring_reg(0, RegSize), 32'h38, 4'hf, value, err);
    if (!err) begin
      fail("SIZE below 64 answered without error");
    end
    reg_access(1'b1, ring_reg(0, RegCtrl), 32'h1, 4'hf, value, err);
    if (!err) begin
      fail("enable with SIZE 0 answered without error");
    end
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "random";
    end
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    reg_bus.req   = 1'b0;
    reg_bus.write = 1'b0;
    reg_bus.addr  = '0;
    reg_bus.wdata = '0;
    reg_bus.wstrb = '0;
    reset_reference();
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("test %s", test);
    check_reset_values();

    case (test)
      "random": run_random(300, 1'b0, 1'b0);
      "wrap": run_random(300, 1'b1, 1'b0);
      "error": begin
        run_error_directed();
        run_random(200, 1'b1, 1'b1);
      end
      "threshold": run_threshold();
      "held_answer": run_held_answer();
      "stall": run_stall(2_250_000, 9, 16 * 65536, 1'b0);
      "stall_long": run_stall(3_600_000, 12, 16 * 875, 1'b1);
      "reset": run_reset();
      default: fail($sformatf("unknown test %s", test));
    endcase

    final_checks();
    for (int ring = 0; ring < NumRings; ring++) begin
      check_accounting(ring);
    end
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d failures", failures);
      $display("TEST FAILED");
    end
    $display("%0d cycles", cycle);
    $finish;
  end

endmodule

// Register block testbench: APB master, unit models and an interrupt model
`timescale 1ps / 1ps
module lfg_tb_regs_bench;
  import lfg_pkg::*;

  localparam int ClkHalf = 1111;
  localparam int WatchdogCycles = 2_000_000;
  localparam int NumUnits = 9;
  localparam int TargetLocal = 9;
  localparam int TargetNone = 10;
  localparam int PendingWords = 3;
  localparam logic [RegW-1:0] IdValue = 32'h4c46_4711;
  localparam logic [5:0][RegW-1:0] ClassBits = {32'hff, 32'h07, 32'h01, 32'h7f, 32'h1f, 32'h07};
  localparam int ClassChannel = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string scenario;

  initial forever #(ClkHalf) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Device
  logic [ApbAddrW-1:0] paddr;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite;
  logic [RegW-1:0] pwdata;
  logic [RegW/8-1:0] pstrb;
  logic [2:0] pprot = 3'b000;
  logic [RegW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic [31:0] epoch_set = '0;
  logic [31:0] snap_set = '0;
  logic [31:0] acq_set = '0;
  logic [31:0] time_set = '0;
  logic [31:0] err_set = '0;
  logic [NumChannels-1:0] chan_set = '0;
  logic [TickW-1:0] wr_tick = '0;
  logic time_valid = 1'b0;
  logic time_lost = 1'b0;
  logic [5:0] irq;

  lfg_reg_if unit_bus[NumUnits] ();

  lfg_regs dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .sample_reg  (unit_bus[0]),
      .dma_reg     (unit_bus[1]),
      .meas_reg    (unit_bus[2]),
      .time_reg    (unit_bus[3]),
      .acq_reg     (unit_bus[4]),
      .sched_reg   (unit_bus[5]),
      .code_reg    (unit_bus[6]),
      .loop_reg    (unit_bus[7]),
      .rcfg_reg    (unit_bus[8]),
      .epoch_set   (epoch_set),
      .snap_set    (snap_set),
      .acq_set     (acq_set),
      .time_set    (time_set),
      .err_set     (err_set),
      .chan_set    (chan_set),
      .wr_tick     (wr_tick),
      .time_valid  (time_valid),
      .time_lost   (time_lost),
      .irq_epoch   (irq[0]),
      .irq_snapshot(irq[1]),
      .irq_acq     (irq[2]),
      .irq_channel (irq[3]),
      .irq_time    (irq[4]),
      .irq_error   (irq[5])
  );

  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit
    lfg_tb_regs_unit #(
        .UnitId(unit)
    ) u_unit (
        .clk  (clk),
        .rst_n(rst_n),
        .bus  (unit_bus[unit])
    );
  end

  function automatic int unit_accesses(int unit);
    case (unit)
      0: return g_unit[0].u_unit.accesses;
      1: return g_unit[1].u_unit.accesses;
      2: return g_unit[2].u_unit.accesses;
      3: return g_unit[3].u_unit.accesses;
      4: return g_unit[4].u_unit.accesses;
      5: return g_unit[5].u_unit.accesses;
      6: return g_unit[6].u_unit.accesses;
      7: return g_unit[7].u_unit.accesses;
      default: return g_unit[8].u_unit.accesses;
    endcase
  endfunction

  function automatic logic [ApbAddrW+RegW+RegW/8:0] unit_last(int unit);
    case (unit)
      0:
      return {
        g_unit[0].u_unit.last_write,
        g_unit[0].u_unit.last_addr,
        g_unit[0].u_unit.last_wdata,
        g_unit[0].u_unit.last_wstrb
      };
      1:
      return {
        g_unit[1].u_unit.last_write,
        g_unit[1].u_unit.last_addr,
        g_unit[1].u_unit.last_wdata,
        g_unit[1].u_unit.last_wstrb
      };
      2:
      return {
        g_unit[2].u_unit.last_write,
        g_unit[2].u_unit.last_addr,
        g_unit[2].u_unit.last_wdata,
        g_unit[2].u_unit.last_wstrb
      };
      3:
      return {
        g_unit[3].u_unit.last_write,
        g_unit[3].u_unit.last_addr,
        g_unit[3].u_unit.last_wdata,
        g_unit[3].u_unit.last_wstrb
      };
      4:
      return {
        g_unit[4].u_unit.last_write,
        g_unit[4].u_unit.last_addr,
        g_unit[4].u_unit.last_wdata,
        g_unit[4].u_unit.last_wstrb
      };
      5:
      return {
        g_unit[5].u_unit.last_write,
        g_unit[5].u_unit.last_addr,
        g_unit[5].u_unit.last_wdata,
        g_unit[5].u_unit.last_wstrb
      };
      6:
      return {
        g_unit[6].u_unit.last_write,
        g_unit[6].u_unit.last_addr,
        g_unit[6].u_unit.last_wdata,
        g_unit[6].u_unit.last_wstrb
      };
      7:
      return {
        g_unit[7].u_unit.last_write,
        g_unit[7].u_unit.last_addr,
        g_unit[7].u_unit.last_wdata,
        g_unit[7].u_unit.last_wstrb
      };
      default:
      return {
        g_unit[8].u_unit.last_write,
        g_unit[8].u_unit.last_addr,
        g_unit[8].u_unit.last_wdata,
        g_unit[8].u_unit.last_wstrb
      };
    endcase
  endfunction

  // Address map as the specification's table gives it
  function automatic int expect_target(logic [ApbAddrW-1:0] addr);
    int a;
    int offset;
    a = int'(addr);
    if (a % 4 != 0) return TargetNone;
    if (a < 'h200) return TargetLocal;
    if (a < 'h300) return 0;
    if (a < 'h400) return 1;
    if (a < 'h500) return 2;
    if (a < 'h600) return 3;
    if (a < 'h700) return 4;
    if (a >= 'h800 && a < 'h900) return 2;
    if (a >= 'h1000 && a < 'h1100) return 5;
    if (a >= 'h10000 && a < 'h10000 + 'h100 * NumChannels) begin
      offset = a % 'h100;
      if (offset < 'h40) return 5;
      if (offset < 'h80) return 6;
      if (offset < 'he0) return 7;
      return 8;
    end
    if (a >= 'h20000 && a < 'h28000) return 6;
    return TargetNone;
  endfunction

  // Model of the global and interrupt registers
  typedef enum {
    KIND_NONE,
    KIND_RO,
    KIND_RW,
    KIND_W1C
  } kind_e;

  logic [RegW-1:0] scratch_m;
  logic [15:0] tick_high_m;
  logic lost_m;
  logic time_valid_m;
  logic [5:0][RegW-1:0] status_m;
  logic [5:0][RegW-1:0] enable_m;
  logic [NumChannels-1:0] pending_m;
  logic [NumChannels-1:0] mask_m;
  logic [5:0] irq_expect;
  bit irq_known = 1'b0;

  function automatic logic [RegW-1:0] build_value();
    return {12'h0, 4'(AcqSnapshotMs), 8'(AcqLanes / 8), 8'(NumChannels)};
  endfunction

  function automatic logic [RegW-1:0] chan_word(logic [NumChannels-1:0] vector, int word);
    logic [PendingWords*RegW-1:0] wide;
    wide = '0;
    wide[NumChannels-1:0] = vector;
    return wide[word*RegW+:RegW];
  endfunction

  // Kind and current value of a local register, count_before this cycle's update
  function automatic kind_e local_kind(int offset, output logic [RegW-1:0] value);
    value = '0;
    case (offset)
      'h000: begin
        value = IdValue;
        return KIND_RO;
      end
      'h004: begin
        value = build_value();
        return KIND_RO;
      end
      'h008: begin
        value = scratch_m;
        return KIND_RW;
      end
      'h00c: begin
        value = wr_tick[31:0];
        return KIND_RO;
      end
      'h010: begin
        value = RegW'(tick_high_m);
        return KIND_RO;
      end
      'h014: begin
        value = RegW'({lost_m, time_valid});
        return KIND_RO;
      end
      'h118: begin
        value = RegW'(|(pending_m & mask_m));
        return KIND_RO;
      end
      default: ;
    endcase
    if (offset >= 'h100 && offset < 'h130) begin
      int class_id;
      class_id = (offset - 'h100) / 8;
      if (offset % 8 == 4) begin
        value = enable_m[class_id];
        return KIND_RW;
      end
      value = status_m[class_id];
      return KIND_W1C;
    end
    if (offset >= 'h140 && offset < 'h140 + 4 * PendingWords) begin
      value = chan_word(pending_m, (offset - 'h140) / 4);
      return KIND_W1C;
    end
    if (offset >= 'h150 && offset < 'h150 + 4 * PendingWords) begin
      value = chan_word(mask_m, (offset - 'h150) / 4);
      return KIND_RW;
    end
    return KIND_NONE;
  endfunction

  typedef struct {
    logic [RegW-1:0] rdata;
    logic            err;
    int              target;
  } response_t;

  response_t local_responses[$];

  function automatic logic [RegW-1:0] strobe_bits(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Writes take effect at the end of the setup cycle, and hardware sets of the same edge win
  always @(posedge clk) begin
    if (!rst_n) begin
      scratch_m    = '0;
      tick_high_m  = '0;
      lost_m       = 1'b0;
      time_valid_m = 1'b0;
      status_m     = '0;
      enable_m     = '0;
      pending_m    = '0;
      mask_m       = '0;
      irq_known    = 1'b0;
      local_responses.delete();
    end else begin
      logic [5:0][RegW-1:0] status_next;
      logic [5:0][RegW-1:0] enable_next;
      logic [NumChannels-1:0] pending_next;
      logic [NumChannels-1:0] mask_next;
      logic [RegW-1:0] scratch_next;
      logic [RegW-1:0] write_bits;
      logic [5:0][RegW-1:0] sets;

      if (irq_known && irq !== irq_expect) begin
        $error("irq %b, expected %b", irq, irq_expect);
        errors++;
      end
      for (int class_id = 0; class_id < 6; class_id++) begin
        irq_expect[class_id] = (class_id == ClassChannel) ? enable_m[class_id][0] && |(pending_m & mask_m)
                                                          : |(status_m[class_id] & enable_m[class_id]);
      end
      irq_known = 1'b1;

      status_next  = status_m;
      enable_next  = enable_m;
      pending_next = pending_m;
      mask_next    = mask_m;
      scratch_next = scratch_m;

      if (psel && !penable && expect_target(paddr) == TargetLocal) begin
        response_t response;
        kind_e kind;
        logic [RegW-1:0] value;
        int offset;
        offset          = int'(paddr);
        kind            = local_kind(offset, value);
        write_bits      = strobe_bits(pstrb);
        response.target = TargetLocal;
        response.err    = (kind == KIND_NONE) || (pwrite && kind == KIND_RO);
        response.rdata  = (pwrite || response.err) ? '0 : value;
        local_responses.push_back(response);
        if (!pwrite && offset == 'h00c) tick_high_m = wr_tick[47:32];
        if (pwrite && !response.err) begin
          if (offset == 'h008) scratch_next = (scratch_m & ~write_bits) | (pwdata & write_bits);
          if (offset >= 'h100 && offset < 'h130) begin
            int class_id;
            class_id = (offset - 'h100) / 8;
            if (offset % 8 == 4) begin
              enable_next[class_id] = ((enable_m[class_id] & ~write_bits) | (pwdata & write_bits))
                  & ClassBits[class_id];
            end else begin
              status_next[class_id] = status_m[class_id] & ~(pwdata & write_bits);
            end
          end
          for (int chan = 0; chan < NumChannels; chan++) begin
            if (offset == 'h140 + 4 * (chan / 32) && pwdata[chan%32] && write_bits[chan%32]) begin
              pending_next[chan] = 1'b0;
            end
            if (offset == 'h150 + 4 * (chan / 32) && write_bits[chan%32]) begin
              mask_next[chan] = pwdata[chan%32];
            end
          end
        end
      end

      sets = {err_set, time_set, 32'h0, acq_set, snap_set, epoch_set};
      for (int class_id = 0; class_id < 6; class_id++) begin
        status_next[class_id] |= sets[class_id] & ClassBits[class_id];
      end
      pending_next |= chan_set;

      if (time_lost) lost_m = 1'b1;
      else if (time_valid && !time_valid_m) lost_m = 1'b0;
      time_valid_m = time_valid;

      status_m  = status_next;
      enable_m  = enable_next;
      pending_m = pending_next;
      mask_m    = mask_next;
      scratch_m = scratch_next;
    end
  end

  // APB master
  int transfers = 0;

  task automatic apb(input bit write, input logic [ApbAddrW-1:0] addr, input logic [RegW-1:0] wdata,
                     input logic [3:0] strb, output logic [RegW-1:0] rdata, output logic err);
    int target;
    int count_before[NumUnits];
    int wait_cycles;
    target = expect_target(addr);
    for (int unit = 0; unit < NumUnits; unit++) count_before[unit] = unit_accesses(unit);
    // Drive and sample on the falling edge, clear of the design's updates.
    // Every caller is at a falling edge, so back-to-back transfers work.
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = addr;
    pwrite  = write;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 1;
    while (!pready) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 80) begin
        $error("%h: no PREADY in 80 cycles", addr);
        errors++;
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    transfers++;

    // Response against the model
    if (target == TargetLocal) begin
      response_t response;
      if (local_responses.size() == 0) begin
        $error("%h: no local response modelled", addr);
        errors++;
      end else begin
        response = local_responses.pop_front();
        if (err !== response.err || (!write && rdata !== response.rdata)) begin
          $error("%s %h: data %h err %b, expected %h err %b", write ? "write" : "read", addr,
                 rdata, err, response.rdata, response.err);
          errors++;
        end
      end
      if (wait_cycles != 1) begin
        $error("%h: global register took %0d access cycles", addr, wait_cycles);
        errors++;
      end
    end else if (target == TargetNone) begin
      if (err !== 1'b1) begin
        $error("%h: no PSLVERR for an unmapped address", addr);
        errors++;
      end
    end
    for (int unit = 0; unit < NumUnits; unit++) begin
      int expected_count;
      expected_count = count_before[unit] + ((unit == target) ? 1 : 0);
      if (unit_accesses(unit) != expected_count) begin
        $error("%h: unit %0d saw %0d accesses, expected %0d", addr, unit, unit_accesses(unit
               ) - count_before[unit], expected_count - count_before[unit]);
        errors++;
      end
    end
    if (target < NumUnits) begin
      logic [ApbAddrW+RegW+RegW/8:0] seen;
      logic [RegW-1:0] answer;
      logic refused;
      seen    = unit_last(target);
      refused = addr[7:2] == 6'h3d;
      answer  = {4'(target), 8'h5a, addr};
      if (seen !== {write, addr, wdata, write ? strb : 4'b0000} && write) begin
        $error("%h: unit %0d saw %h", addr, target, seen);
        errors++;
      end
      if (!write && seen[ApbAddrW+RegW+RegW/8-:ApbAddrW+1] !== {1'b0, addr}) begin
        $error("%h: unit %0d saw read of %h", addr, target, seen);
        errors++;
      end
      if (err !== refused || (!write && !refused && rdata !== answer)) begin
        $error("%h: unit %0d answer %h err %b", addr, target, rdata, err);
        errors++;
      end
    end
  endtask

  task automatic idle(int count);
    repeat (count) @(negedge clk);
  endtask

  // A read whose setup phase starts at once, in the current cycle
  task automatic apb_first(input logic [ApbAddrW-1:0] addr, output logic [RegW-1:0] rdata,
                           output logic err);
    int wait_cycles;
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = addr;
    pwrite  = 1'b0;
    pstrb   = '0;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 1;
    while (!pready && wait_cycles < 80) begin
      @(negedge clk);
      wait_cycles++;
    end
    rdata = prdata;
    err   = pslverr;
    if (wait_cycles != 1) begin
      $error("first access after reset took %0d access cycles", wait_cycles);
      errors++;
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    void'(local_responses.pop_front());
  endtask

  task automatic read_expect(logic [ApbAddrW-1:0] addr, logic [RegW-1:0] value,
                             bit want_err = 1'b0);
    logic [RegW-1:0] rdata;
    logic err;
    apb(1'b0, addr, '0, '0, rdata, err);
    if (err !== want_err || (!want_err && rdata !== value)) begin
      $error("read %h: %h err %b, expected %h err %b", addr, rdata, err, value, want_err);
      errors++;
    end
  endtask

  task automatic write_only(logic [ApbAddrW-1:0] addr, logic [RegW-1:0] value,
                            logic [3:0] strb = 4'hf);
    logic [RegW-1:0] rdata;
    logic err;
    apb(1'b1, addr, value, strb, rdata, err);
  endtask

  task automatic read_only(logic [ApbAddrW-1:0] addr);
    logic [RegW-1:0] rdata;
    logic err;
    apb(1'b0, addr, '0, '0, rdata, err);
  endtask

  // Random interrupt sources
  bit sources_on = 1'b0;
  int set_rate = 8;

  always @(posedge clk) begin
    if (sources_on) begin
      epoch_set <= ($urandom_range(0, set_rate) == 0) ? 32'($urandom) : '0;
      snap_set  <= ($urandom_range(0, set_rate) == 0) ? 32'($urandom) : '0;
      acq_set   <= ($urandom_range(0, set_rate) == 0) ? 32'($urandom) : '0;
      time_set  <= ($urandom_range(0, set_rate) == 0) ? 32'($urandom) : '0;
      err_set   <= ($urandom_range(0, set_rate) == 0) ? 32'($urandom) : '0;
      for (int chan = 0; chan < NumChannels; chan++) begin
        chan_set[chan] <= $urandom_range(0, 16 * set_rate) == 0;
      end
      time_lost <= $urandom_range(0, 20 * set_rate) == 0;
      if ($urandom_range(0, 10 * set_rate) == 0) time_valid <= !time_valid;
      wr_tick <= wr_tick + TickW'($urandom_range(0, 3)) * 64;
    end else begin
      epoch_set <= '0;
      snap_set  <= '0;
      acq_set   <= '0;
      time_set  <= '0;
      err_set   <= '0;
      chan_set  <= '0;
      time_lost <= 1'b0;
    end
  end

  // Every local register and a random local address
  function automatic logic [ApbAddrW-1:0] random_local();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 3) return ApbAddrW'('h100 + 4 * $urandom_range(0, 11));
    if (pick < 5) return ApbAddrW'('h140 + 4 * $urandom_range(0, 7));
    if (pick < 7) return ApbAddrW'(4 * $urandom_range(0, 7));
    return ApbAddrW'($urandom_range(0, 'h1ff));
  endfunction

  task automatic random_transfers(int count, bit writes_local);
    for (int index = 0; index < count; index++) begin
      logic [ApbAddrW-1:0] addr;
      bit write;
      int pick;
      pick = $urandom_range(0, 9);
      if (pick < 4) addr = random_local();
      else if (pick < 8) addr = ApbAddrW'({$urandom} & 32'h000f_fffc);
      else addr = ApbAddrW'($urandom);
      write = writes_local ?
          $urandom_range(0, 1) : (expect_target(addr) != TargetLocal && $urandom_range(0, 1));
      if (write) write_only(addr, $urandom, 4'($urandom));
      else read_only(addr);
      if ($urandom_range(0, 2) == 0) idle($urandom_range(1, 4));
    end
  endtask

  // Boundaries of every range of the map
  task automatic sweep();
    int edges[$];
    edges = '{
        'h000,
        'h0fc,
        'h100,
        'h1fc,
        'h200,
        'h2fc,
        'h300,
        'h3fc,
        'h400,
        'h4fc,
        'h500,
        'h5fc,
        'h600,
        'h6fc,
        'h700,
        'h7fc,
        'h800,
        'h8fc,
        'h900,
        'hffc,
        'h1000,
        'h10fc,
        'h1100,
        'hfffc,
        'h10000,
        'h1003c,
        'h10040,
        'h1007c,
        'h10080,
        'h100dc,
        'h100e0,
        'h100fc,
        'h10100 * NumChannels,
        'h10000 + 'h100 * NumChannels - 4,
        'h10000 + 'h100 * NumChannels,
        'h15ffc,
        'h16000,
        'h17ffc,
        'h18000,
        'h1fffc,
        'h20000,
        'h27ffc,
        'h28000,
        'hffffc,
        'h10001,
        'h10002,
        'h00003,
        'h00009,
        'h20002
    };
    foreach (edges[index]) begin
      read_only(ApbAddrW'(edges[index]));
    end
    for (int a = 0; a < 'h200; a += 4) read_only(ApbAddrW'(a));
    for (int page = 0; page < 'h20; page++)
      read_only(ApbAddrW'(page * 'h100 + 4 * $urandom_range(0, 63)));
    for (int chan = 0; chan < 128; chan++) begin
      read_only(ApbAddrW'('h10000 + 'h100 * chan + 4 * $urandom_range(0, 63)));
    end
    for (int index = 0; index < 400; index++) begin
      read_only(ApbAddrW'($urandom));
    end
  endtask

  // Header addresses: one "address target" pair per line
  task automatic header_check(string path);
    int file;
    int count;
    string name;
    int addr;
    int target;
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("cannot open %s", path);
      errors++;
      return;
    end
    count = 0;
    while ($fscanf(
        file, "%s %h %d\n", name, addr, target
    ) == 3) begin
      if (expect_target(ApbAddrW'(addr)) != target) begin
        $error("header %s at %h: map gives target %0d, header list %0d", name, addr, expect_target(
               ApbAddrW'(addr)), target);
        errors++;
      end
      read_only(ApbAddrW'(addr));
      if (target == TargetLocal && pslverr) begin
        $error("header %s at %h answers PSLVERR", name, addr);
        errors++;
      end
      count++;
    end
    $fclose(file);
    $display("%0d header addresses checked", count);
    if (count < 50) begin
      $error("only %0d header addresses read", count);
      errors++;
    end
  endtask

  // Reset while a transfer waits
  task automatic reset_mid_transfer(logic [ApbAddrW-1:0] addr);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = addr;
    pwrite  = 1'b0;
    pstrb   = '0;
    @(negedge clk);
    penable = 1'b1;
    repeat ($urandom_range(0, 3)) @(negedge clk);
    rst_n = 1'b0;
    repeat ($urandom_range(2, 20)) @(negedge clk);
    if (pready !== 1'b0) begin
      $error("PREADY %b in reset", pready);
      errors++;
    end
    // The master is still in its access phase when reset ends
    rst_n = 1'b1;
    begin
      int wait_cycles;
      wait_cycles = 0;
      do begin
        @(negedge clk);
        wait_cycles++;
      end while (!pready && wait_cycles < 80);
      if (!pready) begin
        $error("transfer held over reset never completed");
        errors++;
      end
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    local_responses.delete();
  endtask

  task automatic first_cycle_access(logic [ApbAddrW-1:0] addr, logic [RegW-1:0] value);
    logic [RegW-1:0] rdata;
    logic err;
    @(negedge clk);
    rst_n = 1'b0;
    repeat ($urandom_range(3, 30)) @(negedge clk);
    if (pready !== 1'b0) begin
      $error("PREADY high in reset");
      errors++;
    end
    // The setup phase is driven in the first cycle after the reset
    rst_n = 1'b1;
    apb_first(addr, rdata, err);
    if (err || rdata !== value) begin
      $error("first access after reset to %h: %h err %b, expected %h", addr, rdata, err, value);
      errors++;
    end
  endtask

  // Scenarios
  initial begin
    string header_path;
    paddr  = '0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb  = '0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "globals";
    $display("scenario %s, %0d channels", scenario, NumChannels);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    case (scenario)
      "globals": begin
        // Reset values, in the first cycle after reset
        read_expect('h000, IdValue);
        read_expect('h004, build_value());
        read_expect('h008, '0);
        read_expect('h00c, '0);
        read_expect('h010, '0);
        read_expect('h014, '0);
        for (int a = 'h100; a < 'h130; a += 4) read_expect(ApbAddrW'(a), '0);
        for (int a = 'h140; a < 'h14c; a += 4) read_expect(ApbAddrW'(a), '0);
        for (int a = 'h150; a < 'h15c; a += 4) read_expect(ApbAddrW'(a), '0);
        // Access types
        write_only('h000, 32'h1234_5678);
        write_only('h004, 32'h1);
        write_only('h00c, 32'h1);
        write_only('h010, 32'h1);
        write_only('h014, 32'h1);
        write_only('h118, 32'h1);
        read_expect('h000, IdValue);
        // Byte strobes on SCRATCH
        write_only('h008, 32'hffff_ffff);
        write_only('h008, 32'h0000_0000, 4'b0101);
        read_expect('h008, 32'hff00_ff00);
        write_only('h008, 32'h1234_5678, 4'b1000);
        read_expect('h008, 32'h1200_ff00);
        write_only('h008, 32'hcafe_f00d, 4'b0000);
        read_expect('h008, 32'h1200_ff00);
        // Enables keep only implemented bits
        for (int class_id = 0; class_id < 6; class_id++) begin
          write_only(ApbAddrW'('h104 + 8 * class_id), 32'hffff_ffff);
          read_expect(ApbAddrW'('h104 + 8 * class_id), ClassBits[class_id]);
        end
        write_only('h150, 32'hffff_ffff, 4'b0011);
        read_expect('h150, chan_word({NumChannels{1'b1}}, 0) & 32'h0000_ffff);
        write_only('h158, 32'hffff_ffff);
        read_expect('h158, chan_word({NumChannels{1'b1}}, 2));
        // Receiver time
        sources_on = 1'b1;
        repeat (50) begin
          random_transfers(4, 1'b0);
          read_only('h00c);
          idle($urandom_range(0, 5));
          read_only('h010);
          read_only('h014);
        end
        sources_on = 1'b0;
      end
      "sweep": begin
        sweep();
        random_transfers(600, 1'b0);
      end
      "irq": begin
        for (int rate = 0; rate < 3; rate++) begin
          set_rate   = (rate == 0) ? 1 : (rate == 1) ? 6 : 40;
          sources_on = 1'b1;
          random_transfers(200, 1'b1);
          for (int class_id = 0; class_id < 6; class_id++) begin
            write_only(ApbAddrW'('h100 + 8 * class_id), 32'hffff_ffff);
            read_only(ApbAddrW'('h100 + 8 * class_id));
          end
          for (int word = 0; word < PendingWords; word++) begin
            write_only(ApbAddrW'('h140 + 4 * word), $urandom);
            write_only(ApbAddrW'('h150 + 4 * word), $urandom);
          end
          sources_on = 1'b0;
          idle(10);
          read_only('h118);
        end
      end
      "reset": begin
        write_only('h008, 32'h5555_aaaa);
        write_only('h104, 32'h7);
        reset_mid_transfer('h008);
        read_expect('h008, '0);
        reset_mid_transfer('h10044);
        read_expect('h104, '0);
        reset_mid_transfer('h20000 + 4 * $urandom_range(0, 100));
        first_cycle_access('h000, IdValue);
        first_cycle_access('h008, '0);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        begin
          logic [RegW-1:0] rdata;
          logic err;
          apb(1'b0, 'h00210, '0, '0, rdata, err);
        end
        random_transfers(100, 1'b1);
      end
      "header": begin
        if (!$value$plusargs("header=%s", header_path)) header_path = "header_addresses.txt";
        header_check(header_path);
      end
      default: begin
        $error("unknown scenario %s", scenario);
        errors++;
      end
    endcase

    idle(5);
    $display("%0d transfers", transfers);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "register test failed");
    end
    $finish;
  end

endmodule

// Smoke test of one correlator engine against a per-sample reference, with bank switches under +switch
module lfg_tb_corr_engine_smoke;
  import lfg_pkg::*;

  localparam int unsigned RandomBursts = 160;
  localparam int unsigned AfterResetBursts = 24;
  localparam int unsigned Watchdog = 200_000;
  localparam int unsigned StallLimit = 400;
  localparam int unsigned FracShift = 32;
  localparam int AccLimit = (1 << (AccW - 1)) - 1;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  lfg_burst_if burst ();
  lfg_evt_if evt ();

  lfg_corr_engine #(
      .EngineId(0)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .burst(burst),
      .evt  (evt)
  );

  // Reference

  // A directed job may also state its dump sample (-1 none, NoCheck to skip)
  // and its latch chip, so the reference is held to the case it was made for
  localparam int NoCheck = -2;

  typedef struct {
    burst_desc_t    desc;
    burst_samples_t samples;
    string          name;
    int             want_dump;
    int             want_latch_chip;
    bit             want_latch_next;
  } job_t;

  typedef struct {
    burst_wb_t wb;
    int        events_before;
    int        ordinal;
    string     name;
  } wb_exp_t;

  typedef struct {
    evt_t  evt;
    int    ordinal;
    int    sample;
    bit    second;
    string name;
  } evt_exp_t;

  // Cycle figures of the engine's timing table
  localparam int unsigned StartLatency = 4;
  localparam int unsigned BurstSpacing = 65;
  localparam int unsigned EventLatency = 7;
  localparam int unsigned WbLatency = 72;

  evt_exp_t exp_evts        [$];
  wb_exp_t  exp_wbs         [$];
  int       ordinal;
  longint   accept_cycle    [int];
  int       events_pushed;
  int       events_seen;
  int       errors;
  int       bursts_checked;
  int       dumps_checked;
  int       latches_checked;

  // Dither of sample n of a block, whose tick is n modulo 64
  function automatic logic [31:0] wipe_dither(input int n);
    logic [5:0] level;
    logic [5:0] reversed;
    level = 6'(n % 64);
    for (int k = 0; k < 6; k++) reversed[k] = level[5-k];
    return 32'((2 * int'(reversed) - 63) * (1 << 20));
  endfunction

  // Table entry k = 8 x quarter + r: the pair of r turned by quarter quarter turns
  function automatic void wipe_entry(input int index, output int cos_value, output int sin_value);
    int pair_cos[8] = '{48, 46, 43, 37, 31, 22, 14, 5};
    int pair_sin[8] = '{5, 14, 22, 31, 37, 43, 46, 48};
    int turned;
    cos_value = pair_cos[index%8];
    sin_value = pair_sin[index%8];
    for (int quarter = 0; quarter < index / 8; quarter++) begin
      turned = cos_value;
      cos_value = -sin_value;
      sin_value = turned;
    end
  endfunction

  // First sample whose prompt, at the burst's own code word, reaches a switch at window offset W
  function automatic int switch_sample(input burst_desc_t d);
    logic [63:0] prompt;
    for (int n = 0; n < SamplesPerBlock; n++) begin
      prompt = (64'(WindowLead) << FracShift) + 64'(d.st.code_frac) + 64'(n) * 64'(d.words.code_fw);
      if ((prompt >> FracShift) >= 64'(d.window.wrap_off)) return n;
    end
    return SamplesPerBlock;
  endfunction

  // Straight per-sample loop over the burst, in the order the specification gives
  function automatic void model(input job_t job, output evt_exp_t evts[$], output wb_exp_t w);
    burst_desc_t d;
    int switch_at;
    bit rate;
    bit fresh;
    bit [WindowChips-1:0] chips;
    int tap_chip;
    logic [63:0] switch_prompt;
    logic [63:0] new_spacing_step;
    logic [63:0] carrier;
    logic [31:0] dithered;
    logic [63:0] car_step;
    logic [63:0] prompt;
    logic [63:0] previous;
    logic [63:0] tap_pos;
    logic [63:0] spacing_step;
    logic [7:0] prompt_chip;
    int sums[NumSums];
    int group_sums[NumSums];
    int i_value;
    int q_value;
    int wiped_i;
    int wiped_q;
    int cos_value;
    int sin_value;
    int replica;
    int index;
    int events;
    int last_group;
    bit dumped;
    evt_exp_t e;

    d = job.desc;
    car_step = {{32{d.words.car_fw[31]}}, d.words.car_fw};
    spacing_step = 64'(d.spacing) << 16;
    new_spacing_step = 64'(d.sw_spacing) << 16;
    switch_at = d.window.switched ? switch_sample(d) : SamplesPerBlock;
    // The rate changes at the switch dump, so not when the previous burst made it
    rate = d.window.switched && (d.sw_rate != RATE_SAME) && (switch_at < SamplesPerBlock) &&
        ((((64'(WindowLead) << FracShift) + 64'(d.st.code_frac) - 64'(d.words.code_fw))
          >> FracShift) < 64'(d.window.wrap_off));
    switch_prompt = (64'(WindowLead) << FracShift) + 64'(d.st.code_frac)
        + 64'(switch_at) * 64'(d.words.code_fw);
    for (int k = 0; k < NumSums; k++) begin
      sums[k] = int'($signed(d.st.acc[k]));
      group_sums[k] = 0;
    end
    dumped = 0;
    events = 0;
    last_group = -1;
    evts.delete();

    for (int n = 0; n < SamplesPerBlock; n++) begin
      carrier = {d.st.car_cycles, d.st.car_phase} + 64'(n) * car_step;
      if (rate && n > switch_at) begin
        prompt   = switch_prompt + 64'(n - switch_at) * 64'(d.sw_code_fw);
        previous = prompt - 64'(d.sw_code_fw);
      end else begin
        prompt = (64'(WindowLead) << FracShift) + 64'(d.st.code_frac)
            + 64'(n) * 64'(d.words.code_fw);
        previous = prompt - 64'(d.words.code_fw);
      end
      prompt_chip = 8'(prompt >> FracShift);
      fresh = d.window.switched && (prompt_chip >= d.window.wrap_off);

      // The accumulators take each group of eight whole and saturate
      if (n % SamplesPerCycle == 0) begin
        for (int k = 0; k < NumSums; k++) begin
          sums[k] = saturate(sums[k] + group_sums[k]);
          group_sums[k] = 0;
        end
      end

      // Dump where the prompt crosses the period start, P(-1) being P(0) - code_fw
      if (d.window.wrap && ((previous >> FracShift) < 64'(d.window.wrap_off))
          && ((prompt >> FracShift) >= 64'(d.window.wrap_off))) begin
        e.evt = '0;
        e.evt.kind = EVT_DUMP;
        e.evt.chan = d.chan;
        e.evt.bank = d.bank;
        e.evt.p.dump.period = d.st.code.period;
        e.evt.p.dump.partial = d.st.partial;
        e.evt.p.dump.sw = d.window.switched;
        e.evt.p.dump.rate = d.window.switched ? d.sw_rate : RATE_SAME;
        e.evt.p.dump.two_bit = d.two_bit;
        for (int k = 0; k < NumSums; k++) begin
          e.evt.p.dump.sums[k] = AccW'(saturate(sums[k] + group_sums[k]));
        end
        e.sample = n;
        e.second = (n / SamplesPerCycle == last_group);
        e.name   = $sformatf("%s dump at sample %0d", job.name, n);
        evts.push_back(e);
        last_group = n / SamplesPerCycle;
        for (int k = 0; k < NumSums; k++) begin
          sums[k] = 0;
          group_sums[k] = 0;
        end
        dumped = 1;
        events++;
      end

      if (d.latch && n == int'(d.latch_off)) begin
        e.evt = '0;
        e.evt.kind = EVT_LATCH;
        e.evt.chan = d.chan;
        e.evt.bank = fresh ? d.sw.bank : d.bank;
        e.evt.p.latch.core.epoch = d.st.next_epoch;
        e.evt.p.latch.core.car_cycles = carrier[63:32];
        e.evt.p.latch.core.car_phase = carrier[31:0];
        if (d.window.wrap && prompt_chip >= d.window.wrap_off) begin
          e.evt.p.latch.core.code_period = d.st.code.period + 1;
          e.evt.p.latch.core.chip = ChipW'(prompt_chip - d.window.wrap_off);
        end else begin
          e.evt.p.latch.core.code_period = d.st.code.period;
          e.evt.p.latch.core.chip = d.st.code.chip + ChipW'(prompt_chip);
        end
        e.evt.p.latch.core.code_frac = prompt[31:0];
        e.evt.p.latch.core.car_fw = d.words.car_fw;
        e.evt.p.latch.core.code_fw = (fresh && rate) ? d.sw_code_fw : d.words.code_fw;
        e.sample = n;
        e.second = (n / SamplesPerCycle == last_group);
        e.name = $sformatf("%s latch at sample %0d", job.name, n);
        evts.push_back(e);
        last_group = n / SamplesPerCycle;
        events++;
      end

      i_value = job.samples[n/64][2*(n%64)] ? -1 : 1;
      q_value = job.samples[n/64][2*(n%64)+1] ? -1 : 1;
      dithered = carrier[31:0] + wipe_dither(n);
      index = int'(dithered[31:27]);
      wipe_entry(index, cos_value, sin_value);
      wiped_i = i_value * cos_value + q_value * sin_value;
      wiped_q = q_value * cos_value - i_value * sin_value;
      chips   = d.window.chips;
      for (int tap = 0; tap < NumTaps; tap++) begin
        tap_pos  = prompt + 64'(2 - tap) * (fresh ? new_spacing_step : spacing_step);
        tap_chip = int'(tap_pos >> FracShift);
        if (d.window.switched && !fresh && tap < 2 && tap_chip == int'(d.window.wrap_off)) begin
          replica = d.window.old_next;
        end else if (d.window.switched && fresh && tap > 2
                     && tap_chip == int'(d.window.wrap_off) - 1) begin
          replica = d.window.new_prev;
        end else begin
          replica = chips[tap_chip];
        end
        replica = replica ^ ((fresh ? d.sw_boc : d.boc) & tap_pos[31]) ? -1 : 1;
        group_sums[2*tap] += wiped_i * replica;
        group_sums[2*tap+1] += wiped_q * replica;
      end
    end

    carrier = {d.st.car_cycles, d.st.car_phase} + 64'(SamplesPerBlock) * car_step;
    w.wb.chan = d.chan;
    w.wb.st.car_cycles = carrier[63:32];
    w.wb.st.car_phase = carrier[31:0];
    if (rate) begin
      w.wb.st.code_frac = d.st.code_frac + 32'(switch_at) * d.words.code_fw
          + 32'(SamplesPerBlock - switch_at) * d.sw_code_fw;
    end else begin
      w.wb.st.code_frac = d.st.code_frac + 32'(SamplesPerBlock) * d.words.code_fw;
    end
    w.wb.sw_dump = d.window.switched && dumped;
    w.wb.st.code = d.window.next;
    for (int k = 0; k < NumSums; k++) w.wb.st.acc[k] = AccW'(saturate(sums[k] + group_sums[k]));
    w.wb.st.next_epoch = d.st.next_epoch + EpochW'(d.latch);
    w.wb.st.partial = d.st.partial && !dumped;
    w.wb.events = 2'(events);
    w.name = job.name;
  endfunction

  // Directed expectations against the model's events
  function automatic void check_intent(input job_t job, input evt_exp_t evts[$]);
    int dump_at;
    dump_at = -1;
    foreach (evts[index]) begin
      if (evts[index].evt.kind == EVT_DUMP) begin
        dump_at = evts[index].sample;
      end else if ((job.want_latch_chip != NoCheck) && ((evts[index].evt.p.latch.core.chip !=
                   ChipW'(job.want_latch_chip)) || (evts[index].evt.p.latch.core.code_period !=
                   job.desc.st.code.period + PeriodW'(job.want_latch_next)))) begin
        $error("%s: reference latches chip %0d of period %0d, case wants chip %0d of period %0d",
               job.name, evts[index].evt.p.latch.core.chip,
               evts[index].evt.p.latch.core.code_period, job.want_latch_chip,
               job.desc.st.code.period + PeriodW'(job.want_latch_next));
        errors++;
      end
    end
    if ((job.want_dump != NoCheck) && (dump_at != job.want_dump)) begin
      $error("%s: reference dumps at sample %0d, case wants %0d", job.name, dump_at, job.want_dump);
      errors++;
    end
  endfunction

  // Expected events and write-back of a descriptor taken now
  function automatic void reference(input job_t job);
    evt_exp_t evts[$];
    wb_exp_t  w;
    model(job, evts, w);
    check_intent(job, evts);
    accept_cycle[ordinal] = $time / 2;
    foreach (evts[index]) begin
      evts[index].ordinal = ordinal;
      exp_evts.push_back(evts[index]);
    end
    events_pushed += int'(w.wb.events);
    w.events_before = events_pushed;
    w.ordinal = ordinal;
    exp_wbs.push_back(w);
    ordinal++;
  endfunction

  // Stimulus

  function automatic burst_desc_t random_desc(input int chan);
    burst_desc_t d;
    d = '0;
    d.chan = ChanW'(chan);
    d.bank = 1'($urandom);
    d.block = {7'($urandom), $urandom};
    d.st.car_cycles = $urandom;
    d.st.car_phase = $urandom;
    d.st.code_frac = $urandom;
    d.st.code.period = $urandom;
    d.st.code.chip = ChipW'($urandom_range(0, CodeLenMax - 1));
    d.st.code.sec = SecIdxW'($urandom);
    d.st.code.lfsr_a = LfsrW'($urandom);
    d.st.code.lfsr_b = LfsrW'($urandom);
    for (int k = 0; k < NumSums; k++) d.st.acc[k] = AccW'($urandom);
    d.st.next_epoch = $urandom;
    d.st.partial = 1'($urandom);
    d.words.car_fw = $urandom;
    d.words.code_fw = $urandom_range(0, CodeWordMax);
    d.spacing = SpacingW'($urandom_range(SpacingMin, SpacingMax));
    d.boc = 1'($urandom);
    d.latch = 1'($urandom);
    d.latch_off = SampleInBlockW'($urandom);
    for (int k = 0; k < WindowChips; k++) d.window.chips[k] = 1'($urandom);
    d.window.wrap = 1'($urandom);
    d.window.wrap_off = WinOffW'(($urandom_range(0, 3) == 0) ? $urandom_range(1, WindowLead + 1) :
                                 $urandom_range(1, WindowChips - 1));
    d.window.next.period = $urandom;
    d.window.next.chip = ChipW'($urandom);
    d.window.next.lfsr_a = LfsrW'($urandom);
    d.window.next.lfsr_b = LfsrW'($urandom);
    d.window.next.count_a = ChipW'($urandom);
    d.window.next.count_b = ChipW'($urandom);
    return d;
  endfunction

  function automatic int saturate(input int value);
    if (value > AccLimit) return AccLimit;
    if (value < -AccLimit - 1) return -AccLimit - 1;
    return value;
  endfunction

  function automatic burst_samples_t random_samples();
    burst_samples_t s;
    for (int w = 0; w < WordsPerBlock; w++) s[w] = {$urandom, $urandom, $urandom, $urandom};
    return s;
  endfunction

  // Choose the code fraction and period start so that sample n is the dump sample
  function automatic void place_dump(inout burst_desc_t d, input int n);
    logic [63:0] reach;
    reach = (64'(WindowLead) << FracShift) + 64'(n) * 64'(d.words.code_fw);
    d.window.wrap = 1'b1;
    if (reach[31:0] == 0) begin
      d.window.wrap_off = 8'(reach >> FracShift);
      d.st.code_frac = 0;
    end else begin
      d.window.wrap_off = 8'(reach >> FracShift) + 8'd1;
      d.st.code_frac = 32'((64'(d.window.wrap_off) << FracShift) - reach);
    end
  endfunction

  job_t jobs[$];
  int chan_counter;

  function automatic job_t new_job(input string name);
    job_t job;
    job.desc = random_desc(chan_counter);
    job.samples = random_samples();
    job.name = name;
    job.want_dump = NoCheck;
    job.want_latch_chip = NoCheck;
    job.want_latch_next = 0;
    chan_counter = (chan_counter + 1) % NumChannels;
    return job;
  endfunction

  // Period starts at window offsets 1 and 2, which the prompt may have passed before the burst
  localparam logic [FreqW-1:0] Word = 32'h0666_6666;
  localparam logic [CodeFracW-1:0] LateFrac = 32'hf000_0000;
  localparam logic [CodeFracW-1:0] LostFrac = 32'h3343_3400;
  localparam int unsigned LostStart = 15;
  localparam int unsigned LostChip = 1008;
  localparam int unsigned LostAdvance = 13;
  localparam int unsigned LostLatch = 3;
  localparam int unsigned LateLatch = 400;

  function automatic void near_start_jobs();
    job_t job;
    job_t first;
    job_t second;
    evt_exp_t evts[$];
    wb_exp_t w;

    job = new_job("W = 1 flagged, latch on sample 0 in the new period");
    job.desc.words.code_fw = Word;
    job.desc.window.wrap = 1;
    job.desc.window.wrap_off = 1;
    job.desc.latch = 1;
    job.desc.latch_off = 0;
    job.want_dump = -1;
    job.want_latch_chip = 1;
    job.want_latch_next = 1;
    jobs.push_back(job);

    job = new_job("W = 1 flagged, late latch in the new period");
    job.desc.words.code_fw = Word;
    job.desc.st.code_frac = 0;
    job.desc.window.wrap = 1;
    job.desc.window.wrap_off = 1;
    job.desc.latch = 1;
    job.desc.latch_off = LateLatch;
    job.want_dump = -1;
    job.want_latch_chip = 10;
    job.want_latch_next = 1;
    jobs.push_back(job);

    job = new_job("W = 2, fraction below the word, dump and latch on sample 0");
    job.desc.words.code_fw = Word;
    job.desc.st.code_frac = 32'h0100_0000;
    job.desc.window.wrap = 1;
    job.desc.window.wrap_off = 2;
    job.desc.latch = 1;
    job.desc.latch_off = 0;
    job.want_dump = 0;
    job.want_latch_chip = 0;
    job.want_latch_next = 1;
    jobs.push_back(job);

    job = new_job("W = 2, fraction one below the word, dump on sample 0");
    job.desc.words.code_fw = Word;
    job.desc.st.code_frac = Word - 1;
    job.desc.window.wrap = 1;
    job.desc.window.wrap_off = 2;
    job.desc.latch = 0;
    job.want_dump = 0;
    jobs.push_back(job);

    job = new_job("W = 2, fraction equal to the word, no dump");
    job.desc.words.code_fw = Word;
    job.desc.st.code_frac = Word;
    job.desc.window.wrap = 1;
    job.desc.window.wrap_off = 2;
    job.desc.latch = 1;
    job.desc.latch_off = 5;
    job.want_dump = -1;
    job.want_latch_chip = 0;
    job.want_latch_next = 1;
    jobs.push_back(job);

    job = new_job("W = 2, fraction above the word, no dump, latch on the last sample");
    job.desc.words.code_fw = Word;
    job.desc.st.code_frac = LateFrac;
    job.desc.window.wrap = 1;
    job.desc.window.wrap_off = 2;
    job.desc.latch = 1;
    job.desc.latch_off = SamplesPerBlock - 1;
    job.want_dump = -1;
    job.want_latch_chip = 13;
    job.want_latch_next = 1;
    jobs.push_back(job);

    job = new_job("W = 2, code word zero, no dump");
    job.desc.words.code_fw = 0;
    job.desc.st.code_frac = 0;
    job.desc.window.wrap = 1;
    job.desc.window.wrap_off = 2;
    job.desc.latch = 1;
    job.desc.latch_off = 77;
    job.want_dump = -1;
    job.want_latch_chip = 0;
    job.want_latch_next = 1;
    jobs.push_back(job);

    // Lost-dump pair on one channel: the first burst ends with P(512) >> 32 on
    // the period start, so the second must dump on its sample 0 with the
    // first burst's end sums
    first = new_job("start exactly at P(512), first burst");
    first.desc.st.code.chip = ChipW'(LostChip);
    first.desc.words.code_fw = Word;
    first.desc.st.code_frac = LostFrac;
    first.desc.window.wrap = 1;
    first.desc.window.wrap_off = WinOffW'(LostStart);
    first.desc.window.next = first.desc.st.code;
    first.desc.window.next.chip = ChipW'(LostChip + LostAdvance);
    first.desc.latch = 0;
    first.want_dump = -1;
    model(first, evts, w);
    jobs.push_back(first);

    // Another channel in between, so the pair is not in the engine at once
    jobs.push_back(new_job("between the lost-dump pair"));

    second = new_job("start exactly at P(512), second burst");
    second.desc.chan = first.desc.chan;
    second.desc.st = w.wb.st;
    second.desc.words = first.desc.words;
    second.desc.window.wrap = 1;
    second.desc.window.wrap_off = WindowLead;
    second.desc.latch = 1;
    second.desc.latch_off = LostLatch;
    second.want_dump = 0;
    second.want_latch_chip = 0;
    second.want_latch_next = 1;
    if ((w.wb.st.code_frac >= Word)
        || (((64'(LostFrac) + 64'(SamplesPerBlock) * 64'(Word)) >> FracShift) != 64'(LostAdvance)))
        begin
      $error("lost-dump pair: first burst ends at fraction 0x%08h", w.wb.st.code_frac);
      errors++;
    end
    model(second, evts, w);
    if ((evts.size() == 0) || (evts[0].evt.kind != EVT_DUMP)
        || (evts[0].evt.p.dump.sums != second.desc.st.acc)) begin
      $error("lost-dump pair: second burst does not dump the first burst's sums on sample 0");
      errors++;
    end
    jobs.push_back(second);
  endfunction

  function automatic void directed_jobs();
    job_t job;

    job = new_job("bpsk plain");
    job.desc.boc = 0;
    job.desc.words.car_fw = 32'h0012_3456;
    job.desc.words.code_fw = 32'h0666_6666;
    job.desc.window.wrap = 0;
    job.desc.latch = 0;
    jobs.push_back(job);

    job = new_job("bpsk dump mid-group, earlier latch");
    job.desc.boc = 0;
    job.desc.words.code_fw = 32'h0666_6666;
    place_dump(job.desc, 8 * 20 + 3);
    job.desc.latch = 1;
    job.desc.latch_off = 100;
    jobs.push_back(job);

    job = new_job("boc latch on the dump sample");
    job.desc.boc = 1;
    job.desc.words.code_fw = 32'h0666_8000;
    place_dump(job.desc, 8 * 33 + 5);
    job.desc.latch = 1;
    job.desc.latch_off = 8 * 33 + 5;
    jobs.push_back(job);

    job = new_job("negative doppler, latch after dump in group");
    job.desc.words.car_fw = -32'sd19088743;
    job.desc.words.code_fw = 32'h0666_5000;
    place_dump(job.desc, 8 * 10 + 2);
    job.desc.latch = 1;
    job.desc.latch_off = 8 * 10 + 6;
    jobs.push_back(job);

    job = new_job("boc latch before dump in group");
    job.desc.boc = 1;
    job.desc.words.car_fw = -32'sd4000000;
    job.desc.words.code_fw = 32'h0666_7000;
    place_dump(job.desc, 8 * 40 + 6);
    job.desc.latch = 1;
    job.desc.latch_off = 8 * 40 + 1;
    jobs.push_back(job);

    job = new_job("dump and latch on the last sample");
    job.desc.words.code_fw = 32'h4000_0000;
    place_dump(job.desc, SamplesPerBlock - 1);
    job.desc.latch = 1;
    job.desc.latch_off = SamplesPerBlock - 1;
    jobs.push_back(job);

    job = new_job("fast code, latch then dump in the first group");
    job.desc.words.code_fw = CodeWordMax;
    place_dump(job.desc, 5);
    job.desc.latch = 1;
    job.desc.latch_off = 0;
    jobs.push_back(job);

    job = new_job("period start out of reach");
    job.desc.window.wrap = 1;
    job.desc.window.wrap_off = 159;
    job.desc.latch = 1;
    job.desc.latch_off = 300;
    jobs.push_back(job);

    job = new_job("boc narrowest spacing");
    job.desc.boc = 1;
    job.desc.spacing = SpacingMin;
    jobs.push_back(job);

    job = new_job("boc widest spacing");
    job.desc.boc = 1;
    job.desc.spacing = SpacingMax;
    job.desc.words.car_fw = 32'h8000_0000;
    jobs.push_back(job);

    job = new_job("accumulators across the sign boundary");
    for (int k = 0; k < NumSums; k++) job.desc.st.acc[k] = (k % 2) ? 24'h7f_fff0 : 24'h80_0008;
    job.desc.window.wrap = 0;
    jobs.push_back(job);
  endfunction

  // Bank switches. The tests fill in the switch sample and advance as the
  // code generator would, from their own search.
  localparam logic [FreqW-1:0] SlowWord = 32'h0666_6666;
  localparam logic [FreqW-1:0] FastWord = 32'h3fff_fffc;
  localparam logic [FreqW-1:0] DownFactor = 32'h1999_999a;
  localparam int unsigned LastSamples = 80;

  function automatic logic [FreqW-1:0] rate_up(input logic [FreqW-1:0] word);
    logic [35:0] scaled;
    scaled = 36'(word) * 36'd10;
    return (scaled > 36'(CodeWordMax)) ? CodeWordMax : scaled[31:0];
  endfunction

  function automatic logic [FreqW-1:0] rate_down(input logic [FreqW-1:0] word);
    logic [63:0] scaled;
    scaled = 64'(word) * 64'(DownFactor);
    return scaled[63:32];
  endfunction

  function automatic void make_switch(inout burst_desc_t d, input rate_change_e rate);
    logic [63:0] total;
    int n_d;
    d.window.wrap = 1'b1;
    d.window.switched = 1'b1;
    d.window.old_next = 1'($urandom);
    d.window.new_prev = 1'($urandom);
    d.sw.valid = 1'b1;
    d.sw.bank = !d.bank;
    d.sw.period = d.st.code.period + 1;
    d.sw.sec = SecIdxW'($urandom);
    d.sw_rate = rate;
    case (rate)
      RATE_UP:   d.sw_code_fw = rate_up(d.words.code_fw);
      RATE_DOWN: d.sw_code_fw = rate_down(d.words.code_fw);
      default:   d.sw_code_fw = d.words.code_fw;
    endcase
    n_d = switch_sample(d);
    d.window.sw_sample = (SampleInBlockW + 1)'(n_d);
    if (rate != RATE_SAME && n_d < SamplesPerBlock &&
        ((((64'(WindowLead) << FracShift) + 64'(d.st.code_frac) - 64'(d.words.code_fw))
          >> FracShift) < 64'(d.window.wrap_off))) begin
      total = 64'(d.st.code_frac) + 64'(n_d) * 64'(d.words.code_fw)
          + 64'(SamplesPerBlock - n_d) * 64'(d.sw_code_fw);
    end else begin
      total = 64'(d.st.code_frac) + 64'(SamplesPerBlock) * 64'(d.words.code_fw);
    end
    d.window.advance = WinOffW'(total >> FracShift);
  endfunction

  function automatic job_t switch_job(input string name, input rate_change_e rate,
                                      input logic [FreqW-1:0] word, input int dump_at,
                                      input int latch_at);
    job_t job;
    job = new_job(name);
    job.desc.words.code_fw = word;
    job.desc.sw_spacing = SpacingW'($urandom_range(SpacingMin, SpacingMax));
    job.desc.sw_boc = !job.desc.boc;
    if (dump_at >= 0) place_dump(job.desc, dump_at);
    make_switch(job.desc, rate);
    job.desc.latch = (latch_at >= 0);
    job.desc.latch_off = SampleInBlockW'((latch_at >= 0) ? latch_at : 0);
    job.want_dump = dump_at;
    return job;
  endfunction

  function automatic void switch_jobs();
    job_t job;
    int dump_at;
    rate_change_e rate;

    jobs.push_back(switch_job("switch spacing and boc", RATE_SAME, SlowWord, 8 * 20 + 3, 8 * 30));
    jobs.push_back(switch_job(
                   "switch latch on the switch dump", RATE_SAME, SlowWord, 8 * 9 + 6, 8 * 9 + 6));
    jobs.push_back(switch_job(
                   "switch widest to narrowest", RATE_SAME, FastWord, 8 * 30 + 1, 8 * 30 + 2));
    jobs[$].desc.spacing = SpacingMax;
    jobs[$].desc.sw_spacing = SpacingMin;
    jobs.push_back(switch_job("switch dump at sample 0", RATE_SAME, SlowWord, 0, 0));
    jobs.push_back(switch_job(
                   "switch in the last samples",
                   RATE_SAME,
                   SlowWord,
                   $urandom_range(
                       SamplesPerBlock - LastSamples, SamplesPerBlock - 1
                   ),
                   -1
                   ));
    jobs[$].desc.latch = 1;
    jobs[$].desc.latch_off = SampleInBlockW'(jobs[$].want_dump);
    jobs.push_back(switch_job(
                   "rate up, latch on the switch dump", RATE_UP, SlowWord, 8 * 12 + 5, 8 * 12 + 5));
    jobs.push_back(switch_job(
                   "rate up, latch after the switch dump", RATE_UP, SlowWord, 8 * 12 + 5, 8 * 12 + 6
                   ));
    jobs.push_back(switch_job(
                   "rate down, latch after the switch dump", RATE_DOWN, FastWord, 8 * 50 + 7, 8 * 51
                   ));
    jobs.push_back(switch_job("rate up, dump at sample 0", RATE_UP, SlowWord, 0, 200));
    jobs.push_back(switch_job("rate down, dump at sample 0", RATE_DOWN, FastWord, 0, 3));
    jobs.push_back(switch_job("rate up in the last group", RATE_UP, SlowWord, 507, 511));
    jobs.push_back(switch_job(
                   "rate down in the last samples",
                   RATE_DOWN,
                   FastWord,
                   $urandom_range(
                       SamplesPerBlock - LastSamples, SamplesPerBlock - 1
                   ),
                   SamplesPerBlock - 1
                   ));

    // A start the prompt passed before the burst: every sample is new, no dump
    job = switch_job("switch passed before the burst", RATE_SAME, SlowWord, -1, 40);
    job.desc.window.wrap_off = 1;
    make_switch(job.desc, RATE_SAME);
    job.want_dump = -1;
    jobs.push_back(job);

    // The same with a rate change: the burst before made the switch dump and
    // took the new word, so this one keeps its own
    job = switch_job("rate up passed before the burst", RATE_UP, SlowWord, -1, 40);
    job.desc.window.wrap_off = 2;
    job.desc.st.code_frac = SlowWord + 32'h0001_0000;
    make_switch(job.desc, RATE_UP);
    job.want_dump = -1;
    jobs.push_back(job);

    // A switch beyond the block's last prompt: only the boundary chip for early taps
    job = switch_job("switch out of reach", RATE_UP, SlowWord, -1, 300);
    job.desc.window.wrap_off = 40;
    make_switch(job.desc, RATE_UP);
    job.want_dump = -1;
    jobs.push_back(job);

    for (int b = 0; b < 48; b++) begin
      rate = rate_change_e'($urandom_range(0, 2));
      dump_at = ($urandom_range(0, 3) == 0) ?
          $urandom_range(SamplesPerBlock - LastSamples, SamplesPerBlock - 1) :
          $urandom_range(0, SamplesPerBlock - 1);
      job = switch_job(
          $sformatf(
              "switch random %0d", b
          ),
          rate,
          (rate == RATE_DOWN) ? $urandom_range(
              32'h3c00_0000, CodeWordMax
          ) : (rate == RATE_UP) ? $urandom_range(
              32'h0600_0000, 32'h06c0_0000
          ) : $urandom_range(
              32'h0600_0000, CodeWordMax
          ),
          dump_at,
          ($urandom_range(
              0, 2
          ) == 0) ? dump_at : $urandom_range(
              0, SamplesPerBlock - 1)
      );
      jobs.push_back(job);
    end
  endfunction

  // Driver, on the falling edge. Every task that hands over to it ends on one.

  bit gaps_enabled;
  bit driver_busy;

  task automatic send(input job_t job);
    int gap;
    gap = gaps_enabled ? (($urandom_range(0, 3) == 0) ? $urandom_range(1, 90) : 0) : 0;
    repeat (gap) @(negedge clk);
    if (!job.desc.window.switched) begin
      job.desc.window.advance = WinOffW'((64'(job.desc.st.code_frac)
                                          + 64'(SamplesPerBlock) * 64'(job.desc.words.code_fw))
                                         >> FracShift);
    end
    burst.desc_valid = 1'b1;
    burst.desc = job.desc;
    burst.samples = job.samples;
    @(posedge clk);
    while (!(rst_n && burst.desc_ready)) @(posedge clk);
    reference(job);
    @(negedge clk);
    burst.desc_valid = 1'b0;
    burst.desc = 'x;
    burst.samples = 'x;
  endtask

  task automatic run_jobs();
    driver_busy = 1;
    while (jobs.size() > 0) send(jobs.pop_front());
    driver_busy = 0;
  endtask

  task automatic drain();
    int quiet;
    quiet = 0;
    while ((exp_wbs.size() > 0 || exp_evts.size() > 0) && quiet < StallLimit) begin
      @(posedge clk);
      quiet++;
    end
    if (exp_wbs.size() > 0 || exp_evts.size() > 0) begin
      $error("engine stalled with %0d write-backs and %0d events outstanding", exp_wbs.size(),
             exp_evts.size());
      errors++;
    end
    @(negedge clk);
  endtask

  // Monitor

  int     idle_run;
  int     max_idle;
  bit     seen_busy;
  bit     busy_before;
  int     started;
  longint start_cycle [int];
  longint now;
  longint want;

  always @(posedge clk) begin
    now = $time / 2;
    if (!rst_n) begin
      exp_evts.delete();
      exp_wbs.delete();
      events_pushed = 0;
      events_seen = 0;
      idle_run = 0;
      seen_busy = 0;
      busy_before = 0;
      started = ordinal;
      start_cycle.delete();
    end else begin
      // Burst start against the timing table
      if (burst.busy && !busy_before) begin
        if (!accept_cycle.exists(started)) begin
          $error("burst started with no descriptor taken");
          errors++;
        end else begin
          want = accept_cycle[started] + StartLatency;
          if (start_cycle.exists(started - 1) && start_cycle[started-1] + BurstSpacing > want) begin
            want = start_cycle[started-1] + BurstSpacing;
          end
          if (now != want) begin
            $error("burst %0d started in cycle %0d, expected %0d", started, now, want);
            errors++;
          end
        end
        start_cycle[started] = now;
        started++;
      end
      busy_before = burst.busy;

      if (evt.valid) begin
        if (exp_evts.size() == 0) begin
          $error("unexpected event %p", evt.evt);
          errors++;
        end else begin
          want = start_cycle[exp_evts[0].ordinal] + exp_evts[0].sample / SamplesPerCycle
              + EventLatency + exp_evts[0].second;
          if (evt.evt !== exp_evts[0].evt) begin
            $error("%s: event mismatch\n  seen     %p\n  expected %p", exp_evts[0].name, evt.evt,
                   exp_evts[0].evt);
            errors++;
          end else if (now != want) begin
            $error("%s: event in cycle %0d, expected %0d", exp_evts[0].name, now, want);
            errors++;
          end else if (exp_evts[0].evt.kind == EVT_DUMP) begin
            dumps_checked++;
          end else begin
            latches_checked++;
          end
          void'(exp_evts.pop_front());
          events_seen++;
        end
      end

      if (burst.wb_valid) begin
        if (exp_wbs.size() == 0) begin
          $error("unexpected write-back for channel %0d", burst.wb.chan);
          errors++;
        end else begin
          want = start_cycle[exp_wbs[0].ordinal] + WbLatency;
          if (burst.wb !== exp_wbs[0].wb) begin
            $error("%s: write-back mismatch\n  seen     %p\n  expected %p", exp_wbs[0].name,
                   burst.wb, exp_wbs[0].wb);
            errors++;
          end
          if (now != want) begin
            $error("%s: write-back in cycle %0d, expected %0d", exp_wbs[0].name, now, want);
            errors++;
          end
          // The next burst's first events may come in the write-back cycle
          if (events_seen < exp_wbs[0].events_before) begin
            $error("%s: write-back after %0d of %0d events", exp_wbs[0].name, events_seen,
                   exp_wbs[0].events_before);
            errors++;
          end
          void'(exp_wbs.pop_front());
          bursts_checked++;
        end
      end

      if (burst.busy) begin
        if (seen_busy && idle_run > max_idle && !gaps_enabled) max_idle = idle_run;
        seen_busy = 1;
        idle_run  = 0;
      end else begin
        idle_run++;
      end
    end
  end

  initial begin
    int cycles;
    cycles = 0;
    @(posedge clk);
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > Watchdog) begin
        $error("watchdog: %0d cycles", Watchdog);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // Sequence

  initial begin
    errors = 0;
    ordinal = 0;
    chan_counter = 0;
    gaps_enabled = 0;
    max_idle = 0;
    rst_n = 1'b0;
    burst.desc_valid = 1'b0;
    burst.desc = 'x;
    burst.samples = 'x;
    repeat (4) @(negedge clk);

    // A descriptor waits in the first cycle after reset
    jobs.push_back(new_job("first after reset"));
    burst.desc_valid = 1'b1;
    burst.desc = jobs[0].desc;
    burst.samples = jobs[0].samples;
    rst_n = 1'b1;
    run_jobs();

    // Directed bursts back to back
    directed_jobs();
    near_start_jobs();
    if ($test$plusargs("switch")) switch_jobs();
    run_jobs();
    drain();
    $display("directed: %0d bursts, %0d dumps, %0d latches checked, longest idle run %0d",
             bursts_checked, dumps_checked, latches_checked, max_idle);
    if (max_idle > 4) begin
      $error("back-to-back bursts left %0d idle cycles", max_idle);
      errors++;
    end

    // Random bursts, back to back and with gaps
    for (int b = 0; b < RandomBursts / 2; b++) jobs.push_back(new_job($sformatf("random %0d", b)));
    run_jobs();
    gaps_enabled = 1;
    for (int b = RandomBursts / 2; b < RandomBursts; b++) begin
      jobs.push_back(new_job($sformatf("random %0d", b)));
    end
    run_jobs();
    drain();

    // Reset in mid-burst, then a descriptor in the first cycle after it
    gaps_enabled = 0;
    for (int b = 0; b < 3; b++) jobs.push_back(new_job($sformatf("cut by reset %0d", b)));
    fork
      run_jobs();
      begin
        wait (burst.busy);
        repeat (70 + $urandom_range(0, 40)) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    jobs.delete();
    repeat (3) @(negedge clk);
    jobs.push_back(new_job("first after mid-burst reset"));
    burst.desc_valid = 1'b1;
    burst.desc = jobs[0].desc;
    burst.samples = jobs[0].samples;
    rst_n = 1'b1;
    run_jobs();
    for (int b = 0; b < AfterResetBursts; b++)
    jobs.push_back(new_job($sformatf("after reset %0d", b)));
    run_jobs();
    drain();

    $display("%0d bursts, %0d dumps, %0d latches checked, %0d errors", bursts_checked,
             dumps_checked, latches_checked, errors);
    if (errors == 0 && bursts_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("corr_engine_smoke failed");
    end
    $finish;
  end

endmodule

// Search sequencer: code fill, checks, derived settings, run and result record
//
// A search latches its settings, fills the code buffer and checks the phase
// range against the code length. It then derives the bin and pass settings,
// starts the search and offers the result once the selector has the floor.
module lfg_acq_ctrl
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       search_cmd,
    input search_cfg_t                cfg,
    input logic        [SnapNumW-1:0] snap_num,
    input logic                       capture_cmd,

    // Aiding
    input logic             aid_centre,
    input logic             aid_phase,
    input logic [FreqW-1:0] aid_car_ratio,
    input logic [ RegW-1:0] aid_code_ratio,
    input logic [     15:0] aid_code_offset,

    // Code buffer
    output logic             fill_start,
    input  logic             fill_done,
    input  logic             fill_err,
    input  logic [ChipW-1:0] code_length,

    // Engines
    output logic                      run_start,
    output search_cfg_t               run_cfg,
    output search_plan_t              plan,
    input  logic                      select_done,
    input  peak_t                     peaks      [NumPeaks],
    input  logic         [       1:0] peak_count,
    input  logic         [PowerW-1:0] noise,

    // Record
    lfg_rec_if.producer rec,

    // Status
    output logic                   searching,
    output logic                   fill_flag,
    output logic [     CauseW-1:0] cause,
    output logic                   done_set,
    output logic                   fail_set,
    output logic [ 2*AxiDataW-1:0] result,
    output logic [   NumBands-1:0] band_result,
    output logic [CycleCountW-1:0] cycles,

    // Last result kept for handovers
    output logic                 result_valid,
    output logic [HalfChipW-1:0] held_phase  [NumPeaks],
    output logic [    FreqW-1:0] held_word   [NumPeaks]
);

  localparam logic [UnitBeatsW-1:0] ResultBeats = UnitBeatsW'(2);

  typedef enum logic [3:0] {
    CTRL_IDLE,
    CTRL_FILL,
    CTRL_AID,
    CTRL_CHECK,
    CTRL_CENTRE,
    CTRL_PASSES,
    CTRL_SIZES,
    CTRL_RUN,
    CTRL_OFFER,
    CTRL_BEAT0,
    CTRL_BEAT1
  } ctrl_state_e;

  ctrl_state_e                    state_q;
  search_cfg_t                    cfg_q;
  search_plan_t                   plan_q;
  logic         [       BinW-1:0] loop_q;
  logic signed  [  HalfChipW+1:0] remaining_q;
  logic         [CycleCountW-1:0] count_q;
  logic         [CycleCountW-1:0] cycles_q;
  logic                           fill_flag_q;
  logic         [     CauseW-1:0] cause_q;
  logic                           done_q;
  logic                           fail_q;
  logic         [ 2*AxiDataW-1:0] record;
  logic         [ 2*AxiDataW-1:0] result_q;
  logic         [   NumBands-1:0] band_result_q;
  logic         [  DecCountW-1:0] per_ms;
  logic                           result_valid_q;
  logic         [  HalfChipW-1:0] held_phase_q      [NumPeaks];
  logic         [      FreqW-1:0] held_word_q       [NumPeaks];

  // Aiding settings and the per-band memory of the best peak
  logic                           aid_centre_q;
  logic                           aid_phase_q;
  logic         [      FreqW-1:0] aid_car_ratio_q;
  logic         [       RegW-1:0] aid_code_ratio_q;
  logic         [           15:0] aid_code_offset_q;
  logic         [      FreqW-1:0] memory_word_q     [NumBands];
  logic         [  HalfChipW-1:0] memory_phase_q    [NumBands];
  logic                           aid_start;
  logic                           aid_done;
  logic         [      FreqW-1:0] aid_centre_word;
  logic         [  HalfChipW-1:0] aid_first;

  assign per_ms = (cfg_q.mode == SIG_BPSK10) ? DecCountW'(DecPerMsFast) : DecCountW'(DecPerMsSlow);

  // Record
  always_comb begin
    acq_record_t fields;
    peak_t       shown  [NumPeaks];
    for (int peak = 0; peak < NumPeaks; peak++) begin
      shown[peak] = (peak < int'(peak_count)) ? peaks[peak] : '0;
    end
    fields          = '0;
    fields.rtype    = REC_ACQ;
    fields.band     = cfg_q.band;
    fields.peaks    = peak_count;
    fields.tag      = cfg_q.tag;
    fields.noise    = noise;
    fields.power1   = shown[0].power;
    fields.power2   = shown[1].power;
    fields.power3   = shown[2].power;
    fields.phase1   = 16'(shown[0].phase);
    fields.bin1     = shown[0].bin;
    fields.phase2   = 16'(shown[1].phase);
    fields.bin2     = shown[1].bin;
    fields.phase3   = 16'(shown[2].phase);
    fields.bin3     = shown[2].bin;
    fields.snap_num = snap_num;
    record          = fields;
  end

  // Sequencing. A run starts the wipe, the buffer, the replica stream, the
  // issue logic and the selector together.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= CTRL_IDLE;
      count_q        <= '0;
      cycles_q       <= '0;
      fill_flag_q    <= 1'b0;
      cause_q        <= '0;
      done_q         <= 1'b0;
      fail_q         <= 1'b0;
      result_q       <= '0;
      band_result_q  <= '0;
      result_valid_q <= 1'b0;
    end else begin
      done_q  <= 1'b0;
      fail_q  <= 1'b0;
      count_q <= count_q + 1'b1;
      if (capture_cmd) begin
        band_result_q  <= '0;
        result_valid_q <= 1'b0;
      end
      unique case (state_q)
        CTRL_IDLE: begin
          if (search_cmd) begin
            state_q     <= CTRL_FILL;
            count_q     <= CycleCountW'(1);
            fill_flag_q <= 1'b0;
          end
        end
        CTRL_FILL: begin
          if (fill_err) begin
            state_q <= CTRL_IDLE;
            cause_q <= CauseFill;
            fail_q  <= 1'b1;
          end else if (fill_done) begin
            state_q     <= (aid_centre_q || aid_phase_q) ? CTRL_AID : CTRL_CHECK;
            fill_flag_q <= 1'b1;
          end
        end
        CTRL_AID: begin
          if (aid_done) begin
            state_q <= CTRL_CHECK;
          end
        end
        CTRL_CHECK: begin
          if (cfg_q.first >= plan_q.two_len || cfg_q.count > plan_q.two_len
              || (plan_q.fast && cfg_q.count > HalfChipW'(AcqLanes))) begin
            state_q <= CTRL_IDLE;
            cause_q <= CauseRange;
            fail_q  <= 1'b1;
          end else begin
            state_q <= CTRL_CENTRE;
          end
        end
        CTRL_CENTRE: begin
          if (loop_q == '0) begin
            state_q <= CTRL_PASSES;
          end
        end
        CTRL_PASSES: begin
          if (remaining_q <= 0) begin
            state_q <= CTRL_SIZES;
          end
        end
        CTRL_SIZES: begin
          if (loop_q == '0) begin
            state_q <= CTRL_RUN;
          end
        end
        CTRL_RUN: begin
          if (select_done) begin
            state_q <= CTRL_OFFER;
          end
        end
        CTRL_OFFER: begin
          if (rec.unit_ready) begin
            state_q <= rec.unit_accept ? CTRL_BEAT0 : CTRL_IDLE;
            cycles_q <= count_q;
            done_q <= 1'b1;
            result_q <= record;
            result_valid_q <= 1'b1;
            if (peak_count != '0) begin
              band_result_q[cfg_q.band]  <= 1'b1;
              memory_word_q[cfg_q.band]  <= peaks[0].word;
              memory_phase_q[cfg_q.band] <= peaks[0].phase;
            end
          end
        end
        CTRL_BEAT0: begin
          if (rec.beat_ready) begin
            state_q <= CTRL_BEAT1;
          end
        end
        CTRL_BEAT1: begin
          if (rec.beat_ready) begin
            state_q <= CTRL_IDLE;
          end
        end
        default: state_q <= CTRL_IDLE;
      endcase
    end
  end

  // Peaks of the last result, with the bin words that the record leaves out
  always_ff @(posedge clk) begin
    if (state_q == CTRL_OFFER && rec.unit_ready) begin
      for (int peak = 0; peak < NumPeaks; peak++) begin
        held_phase_q[peak] <= peaks[peak].phase;
        held_word_q[peak]  <= peaks[peak].word;
      end
    end
  end

  // Derived settings: the first bin word, the pass count and the bin sizes,
  // each from a short sequential loop
  always_ff @(posedge clk) begin
    if (state_q == CTRL_IDLE && search_cmd) begin
      cfg_q             <= cfg;
      aid_centre_q      <= aid_centre;
      aid_phase_q       <= aid_phase;
      aid_car_ratio_q   <= aid_car_ratio;
      aid_code_ratio_q  <= aid_code_ratio;
      aid_code_offset_q <= aid_code_offset;
    end
    if (state_q == CTRL_AID && aid_done) begin
      if (aid_centre_q) begin
        cfg_q.centre <= aid_centre_word;
      end
      if (aid_phase_q) begin
        cfg_q.first <= aid_first;
      end
    end
    unique case (state_q)
      CTRL_FILL: begin
        plan_q.two_len <= HalfChipW'({code_length, 1'b0});
        plan_q.fast    <= cfg_q.mode == SIG_BPSK10;
        plan_q.boc     <= cfg_q.mode == SIG_BOC11;
      end
      CTRL_CHECK: begin
        plan_q.first_word <= cfg_q.centre;
        loop_q            <= cfg_q.bin_count >> 1;
      end
      CTRL_CENTRE: begin
        if (loop_q != '0) begin
          plan_q.first_word <= plan_q.first_word - cfg_q.step;
          loop_q            <= loop_q - 1'b1;
        end
        plan_q.passes <= '0;
        remaining_q   <= (HalfChipW + 2)'(cfg_q.count);
      end
      CTRL_PASSES: begin
        if (remaining_q > 0) begin
          plan_q.passes <= plan_q.passes + 1'b1;
          remaining_q   <= remaining_q - (HalfChipW + 2)'(AcqLanes);
        end
        plan_q.interval <= per_ms << (cfg_q.coh >> 1);
        plan_q.samples  <= '0;
        plan_q.groups   <= '0;
        loop_q          <= BinW'(cfg_q.noncoh);
      end
      CTRL_SIZES: begin
        if (loop_q != '0) begin
          plan_q.samples <= plan_q.samples + plan_q.interval;
          plan_q.groups  <= plan_q.groups + (GroupW'(GroupsPerMs) << (cfg_q.coh >> 1));
          loop_q         <= loop_q - 1'b1;
        end
      end
      default: ;
    endcase
  end

  assign fill_start = state_q == CTRL_IDLE && search_cmd;
  assign aid_start  = state_q == CTRL_FILL && fill_done && !fill_err && (aid_centre_q || aid_phase_q);

  lfg_acq_aid u_aid (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (aid_start),
      .other_word (memory_word_q[!cfg_q.band]),
      .other_phase(memory_phase_q[!cfg_q.band]),
      .car_ratio  (aid_car_ratio_q),
      .code_ratio (aid_code_ratio_q),
      .code_offset(aid_code_offset_q),
      .count      (cfg_q.count),
      .two_len    (plan_q.two_len),
      .done       (aid_done),
      .centre     (aid_centre_word),
      .first      (aid_first)
  );
  assign run_start = state_q == CTRL_SIZES && loop_q == '0;
  assign run_cfg = cfg_q;
  assign plan = plan_q;

  // Result unit, offered as one two-beat unit
  assign rec.unit_valid = state_q == CTRL_OFFER;
  assign rec.unit_beats = ResultBeats;
  assign rec.beat_valid = (state_q == CTRL_BEAT0) || (state_q == CTRL_BEAT1);
  assign rec.beat_data  = (state_q == CTRL_BEAT1) ? result_q[2*AxiDataW-1:AxiDataW]
      : result_q[AxiDataW-1:0];
  assign rec.beat_last = state_q == CTRL_BEAT1;

  assign searching = state_q != CTRL_IDLE;
  assign fill_flag = fill_flag_q;
  assign cause = cause_q;
  assign done_set = done_q;
  assign fail_set = fail_q;
  assign result = result_q;
  assign band_result = band_result_q;
  assign cycles = cycles_q;
  assign result_valid = result_valid_q;
  assign held_phase = held_phase_q;
  assign held_word = held_word_q;

endmodule

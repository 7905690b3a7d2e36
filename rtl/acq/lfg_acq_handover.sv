// Handover: start image from a peak of the last result, passed to the sequencer
//
// A HANDOVER write latches the peak's phase and bin word, the snapshot tick and
// the handover settings, and the aided code word is then formed one step per
// cycle. The image is held until the sequencer takes it, and the sequencer's
// done decides whether the handover completed or failed.
module lfg_acq_handover
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command and its sources, sampled in the accepting cycle
    input logic                 cmd,
    input logic [    ChanW-1:0] cmd_chan,
    input logic [          1:0] cmd_peak,
    input logic [HalfChipW-1:0] peak_phase[NumPeaks],
    input logic [    FreqW-1:0] peak_word [NumPeaks],
    input logic [    TickW-1:0] snap_tick,
    input logic [    FreqW-1:0] code_nom,
    input logic [         15:0] ratio,
    input logic [          4:0] shift,
    input logic [  PeriodW-1:0] period,

    lfg_handover_if.acq handover,

    // Status
    output logic              busy,
    output logic [CauseW-1:0] cause,
    output logic              done_set,
    output logic              fail_set
);

  localparam int unsigned HalfW = 16;
  localparam int unsigned ByteW = 8;
  localparam int unsigned PartW = HalfW + ByteW + 1;
  localparam int unsigned ProductW = FreqW + HalfW;

  typedef enum logic [2:0] {
    HO_IDLE,
    HO_MUL,
    HO_PARTIAL,
    HO_SUM,
    HO_SHIFT,
    HO_NOMINAL,
    HO_REQUEST,
    HO_WAIT
  } ho_state_e;

  ho_state_e                   state_q;
  logic        [    ChanW-1:0] chan_q;
  logic        [HalfChipW-1:0] phase_q;
  logic        [    FreqW-1:0] word_q;
  logic        [    TickW-1:0] tick_q;
  logic        [    FreqW-1:0] code_nom_q;
  logic        [         15:0] ratio_q;
  logic        [          4:0] shift_q;
  logic        [  PeriodW-1:0] period_q;
  logic        [  2*HalfW-1:0] low_q;
  logic        [    FreqW-1:0] high_q;
  logic        [    PartW-1:0] low_by_low_q;
  logic        [    PartW-1:0] low_by_high_q;
  logic        [    PartW-1:0] high_by_low_q;
  logic        [    PartW-1:0] high_by_high_q;
  logic        [    HalfW-1:0] word_low;
  logic signed [    HalfW-1:0] word_high;
  logic        [      ByteW:0] ratio_low;
  logic        [      ByteW:0] ratio_high;
  logic        [    PartW-1:0] low_by_low;
  logic        [    PartW-1:0] low_by_high;
  logic        [    PartW-1:0] high_by_low;
  logic        [    PartW-1:0] high_by_high;
  logic        [ ProductW-1:0] product_q;
  logic        [    FreqW-1:0] aid_q;
  logic        [    FreqW-1:0] code_q;
  logic        [    FreqW-1:0] code_word;
  logic        [   CauseW-1:0] cause_q;
  logic        [HalfChipW-1:0] chosen_phase;
  logic        [    FreqW-1:0] chosen_word;
  logic                        done_q;
  logic                        fail_q;

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= HO_IDLE;
      cause_q <= '0;
      done_q  <= 1'b0;
      fail_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      fail_q <= 1'b0;
      unique case (state_q)
        HO_IDLE:    if (cmd) state_q <= HO_MUL;
        HO_MUL:     state_q <= HO_PARTIAL;
        HO_PARTIAL: state_q <= HO_SUM;
        HO_SUM:     state_q <= HO_SHIFT;
        HO_SHIFT:   state_q <= HO_NOMINAL;
        HO_NOMINAL: state_q <= HO_REQUEST;
        HO_REQUEST: if (handover.ack) state_q <= HO_WAIT;
        HO_WAIT: begin
          if (handover.done) begin
            state_q <= HO_IDLE;
            done_q  <= !handover.err;
            fail_q  <= handover.err;
            if (handover.err) begin
              cause_q <= handover.cause;
            end
          end
        end
        default:    state_q <= HO_IDLE;
      endcase
    end
  end

  // Peak named by the command. The register window has already refused a
  // write that names a peak the result does not hold.
  always_comb begin
    chosen_phase = '0;
    chosen_word  = '0;
    for (int peak = 0; peak < NumPeaks; peak++) begin
      if (cmd_peak == 2'(peak)) begin
        chosen_phase = peak_phase[peak];
        chosen_word  = peak_word[peak];
      end
    end
  end

  // Command fields
  always_ff @(posedge clk) begin
    if (state_q == HO_IDLE && cmd) begin
      chan_q     <= cmd_chan;
      phase_q    <= chosen_phase;
      word_q     <= chosen_word;
      tick_q     <= snap_tick;
      code_nom_q <= code_nom;
      ratio_q    <= ratio;
      shift_q    <= shift;
      period_q   <= period;
    end
  end

  // Aided code word: four 16x8 partial products, two partial sums, their sum,
  // the shift and the nominal word, one step a cycle
  // The bin word is signed and A is unsigned, so the high half of the word
  // is a signed multiply against each byte of A with a zero sign bit. The
  // products are formed outside the state case to keep them apart.
  assign word_low = word_q[HalfW-1:0];
  assign word_high = word_q[FreqW-1:HalfW];
  assign ratio_low = {1'b0, ratio_q[ByteW-1:0]};
  assign ratio_high = {1'b0, ratio_q[HalfW-1:ByteW]};
  assign low_by_low = PartW'(word_low * ratio_low);
  assign low_by_high = PartW'(word_low * ratio_high);
  assign high_by_low = PartW'(word_high * $signed(ratio_low));
  assign high_by_high = PartW'(word_high * $signed(ratio_high));

  always_ff @(posedge clk) begin
    if (state_q == HO_MUL) begin
      low_by_low_q   <= low_by_low;
      low_by_high_q  <= low_by_high;
      high_by_low_q  <= high_by_low;
      high_by_high_q <= high_by_high;
    end
  end

  always_ff @(posedge clk) begin
    unique case (state_q)
      HO_PARTIAL: begin
        low_q  <= (2 * HalfW)'(low_by_low_q) + ((2 * HalfW)'(low_by_high_q) << ByteW);
        high_q <= FreqW'($signed(high_by_low_q)) + (FreqW'($signed(high_by_high_q)) << ByteW);
      end
      HO_SUM: product_q <= {high_q + FreqW'(low_q[2*HalfW-1:HalfW]), low_q[HalfW-1:0]};
      HO_SHIFT: aid_q <= FreqW'($signed(product_q) >>> shift_q);
      HO_NOMINAL: code_q <= code_nom_q + aid_q;
      default: ;
    endcase
  end

  // Clamp to 0 to CodeWordMax, with the sum taken as signed
  always_comb begin
    if (code_q[FreqW-1]) begin
      code_word = '0;
    end else if (code_q > CodeWordMax) begin
      code_word = CodeWordMax;
    end else begin
      code_word = code_q;
    end
  end

  // Image
  assign handover.req = state_q == HO_REQUEST;
  assign handover.chan = chan_q;
  assign handover.src_tick = tick_q;
  assign handover.chip = ChipW'(phase_q >> 1);
  assign handover.code_frac = {phase_q[0], {(CodeFracW - 1) {1'b0}}};
  assign handover.period = period_q;
  assign handover.words.car_fw = word_q;
  assign handover.words.code_fw = code_word;

  assign busy = state_q != HO_IDLE;
  assign cause = cause_q;
  assign done_set = done_q;
  assign fail_set = fail_q;

endmodule

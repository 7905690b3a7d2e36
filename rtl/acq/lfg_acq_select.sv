// Peak selector and noise floor
//
// The last drain of every pass sends eight cell powers at a time, and the
// selector takes them one per cycle in search order, keeping the three
// strongest distinct peaks. Every power also goes into a 56-bit sum, which a
// long division by the cell count turns into the noise floor after the last bin.
module lfg_acq_select
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 start,
    input logic [     BinW-1:0] bin_count,
    input logic [    PassW-1:0] passes,
    input logic [HalfChipW-1:0] count,
    input logic [HalfChipW-1:0] first,
    input logic [HalfChipW-1:0] two_len,
    input logic [    FreqW-1:0] first_word,
    input logic [    FreqW-1:0] step,

    input logic                            word_valid,
    input logic [RowLanes-1:0][PowerW-1:0] word_power,

    output logic               done,
    output peak_t              peaks     [NumPeaks],
    output logic  [       1:0] peak_count,
    output logic  [PowerW-1:0] noise
);

  localparam int unsigned SerialW = $clog2(RowLanes + 1);
  localparam int unsigned CellW = HalfChipW + 1;
  localparam int unsigned RemW = CellCountW + 1;
  localparam int unsigned DivStepW = $clog2(NoiseSumW + 1);
  localparam int unsigned NoiseLowW = 32;
  localparam int unsigned NoiseHighW = NoiseSumW - NoiseLowW;
  localparam logic [HalfChipW-1:0] CloseSpan = 15'd2;

  typedef enum logic [1:0] {
    SEL_IDLE,
    SEL_RUN,
    SEL_FLUSH,
    SEL_DIVIDE
  } sel_state_e;

  sel_state_e                              state_q;

  // Serializer and search position
  logic       [  RowLanes-1:0][PowerW-1:0] serial_q;
  logic       [   SerialW-1:0]             serial_left_q;
  logic       [     CellW-1:0]             cell_q;
  logic       [     CellW-1:0]             cells_per_bin_q;
  logic       [ HalfChipW-1:0]             phase_q;
  logic       [      BinW-1:0]             bin_q;
  logic       [           7:0]             bin_signed_q;
  logic       [     FreqW-1:0]             word_q;
  logic                                    emit;
  logic                                    last_cell;

  // Candidate
  logic                                    cand_valid_q;
  logic                                    cand_last_q;
  peak_t                                   cand_q;
  logic       [ HalfChipW-1:0]             close_far_q;

  // Peaks
  peak_t                                   peak_q          [NumPeaks];
  logic       [  NumPeaks-1:0]             held_q;
  peak_t                                   peak_next       [NumPeaks];
  logic       [  NumPeaks-1:0]             held_next;

  // Noise
  logic       [ NoiseLowW-1:0]             noise_low_q;
  logic       [    PowerW-1:0]             noise_add_q;
  logic                                    noise_carry_q;
  logic       [NoiseHighW-1:0]             noise_high_q;
  logic       [CellCountW-1:0]             divisor_q;
  logic       [      BinW-1:0]             bin_count_q;
  logic       [ HalfChipW-1:0]             count_q;
  logic       [ NoiseSumW-1:0]             dividend_q;
  logic       [      RemW-1:0]             remainder_q;
  logic       [    PowerW-1:0]             quotient_q;
  logic       [  DivStepW-1:0]             div_step_q;
  logic       [        RemW:0]             trial;
  logic       [           1:0]             flush_q;
  logic                                    done_q;

  // Serializer
  assign emit      = serial_left_q != '0;
  assign last_cell = cell_q == cells_per_bin_q - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serial_left_q <= '0;
    end else if (word_valid) begin
      serial_left_q <= SerialW'(RowLanes);
    end else if (emit) begin
      serial_left_q <= serial_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      serial_q <= word_power;
    end else if (emit) begin
      serial_q <= serial_q >> PowerW;
    end
  end

  // Search position of the emitted cell
  always_ff @(posedge clk) begin
    if (start) begin
      cell_q          <= '0;
      cells_per_bin_q <= CellW'({passes, {LaneW{1'b0}}});
      phase_q         <= first;
      bin_q           <= '0;
      bin_signed_q    <= -8'(bin_count >> 1);
      word_q          <= first_word;
      close_far_q     <= two_len - CloseSpan;
    end else if (emit) begin
      if (last_cell) begin
        cell_q       <= '0;
        phase_q      <= first;
        bin_q        <= bin_q + 1'b1;
        bin_signed_q <= bin_signed_q + 1'b1;
        word_q       <= word_q + step;
      end else begin
        cell_q  <= cell_q + 1'b1;
        phase_q <= (phase_q == two_len - 1'b1) ? '0 : phase_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
      cand_last_q  <= 1'b0;
    end else begin
      cand_valid_q <= emit && (cell_q < CellW'(count));
      cand_last_q  <= emit && last_cell && (bin_q == bin_count - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    noise_add_q <= (emit && (cell_q < CellW'(count))) ? serial_q[0] : '0;
    if (emit) begin
      cand_q.power <= serial_q[0];
      cand_q.index <= HalfChipW'(cell_q);
      cand_q.phase <= phase_q;
      cand_q.bin   <= bin_signed_q;
      cand_q.word  <= word_q;
    end
  end

  // Peak update. Each candidate of the phase range is compared with the three
  // held peaks in one cycle: a close and stronger peak drops it, otherwise it
  // removes the close ones and is inserted by power.
  always_comb begin
    logic [NumPeaks-1:0] close;
    logic [NumPeaks-1:0] stronger;
    logic [HalfChipW-1:0] distance;
    int slot;
    slot = 0;
    for (int peak = 0; peak < NumPeaks; peak++) begin
      distance = cand_q.index - peak_q[peak].index;
      close[peak]    = held_q[peak] && (peak_q[peak].bin == cand_q.bin)
          && ((distance <= CloseSpan) || (distance >= close_far_q));
      stronger[peak] = held_q[peak] && (peak_q[peak].power >= cand_q.power);
    end
    peak_next = peak_q;
    held_next = held_q;
    if (cand_valid_q && !(|(close & stronger))) begin
      held_next = '0;
      slot = 0;
      for (int peak = 0; peak < NumPeaks; peak++) begin
        if (held_q[peak] && !close[peak] && stronger[peak] && slot < NumPeaks) begin
          peak_next[slot] = peak_q[peak];
          held_next[slot] = 1'b1;
          slot++;
        end
      end
      if (slot < NumPeaks) begin
        peak_next[slot] = cand_q;
        held_next[slot] = 1'b1;
        slot++;
      end
      for (int peak = 0; peak < NumPeaks; peak++) begin
        if (held_q[peak] && !close[peak] && !stronger[peak] && slot < NumPeaks) begin
          peak_next[slot] = peak_q[peak];
          held_next[slot] = 1'b1;
          slot++;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  always_ff @(posedge clk) begin
    peak_q <= peak_next;
  end

  // Noise sum, the upper part one cycle behind
  always_ff @(posedge clk) begin
    logic [NoiseLowW:0] low_sum;
    if (start) begin
      noise_low_q   <= '0;
      noise_carry_q <= 1'b0;
      noise_high_q  <= '0;
      bin_count_q   <= bin_count;
      count_q       <= count;
    end else begin
      low_sum = {1'b0, noise_low_q} + {1'b0, noise_add_q};
      noise_low_q   <= low_sum[NoiseLowW-1:0];
      noise_carry_q <= low_sum[NoiseLowW];
      noise_high_q  <= noise_high_q + NoiseHighW'(noise_carry_q);
    end
  end

  // The cell count is needed only by the final division, so its multiply
  // runs freely a cycle behind the start
  always_ff @(posedge clk) begin
    divisor_q <= CellCountW'(bin_count_q) * CellCountW'(count_q);
  end

  // Sequencing and long division
  assign trial = {remainder_q, dividend_q[NoiseSumW-1]} - {1'b0, 1'b0, divisor_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SEL_IDLE;
      done_q  <= 1'b0;
      flush_q <= '0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        SEL_IDLE: begin
          if (start) begin
            state_q <= SEL_RUN;
          end
        end
        SEL_RUN: begin
          if (cand_last_q) begin
            state_q <= SEL_FLUSH;
            flush_q <= '0;
          end
        end
        SEL_FLUSH: begin
          flush_q <= flush_q + 1'b1;
          if (flush_q == 2'd1) begin
            state_q <= SEL_DIVIDE;
          end
        end
        SEL_DIVIDE: begin
          if (div_step_q == DivStepW'(NoiseSumW - 1)) begin
            state_q <= SEL_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= SEL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SEL_FLUSH) begin
      dividend_q  <= {noise_high_q, noise_low_q};
      remainder_q <= '0;
      quotient_q  <= '0;
      div_step_q  <= '0;
    end else if (state_q == SEL_DIVIDE) begin
      div_step_q <= div_step_q + 1'b1;
      dividend_q <= dividend_q << 1;
      if (!trial[RemW]) begin
        remainder_q <= trial[RemW-1:0];
        quotient_q  <= {quotient_q[PowerW-2:0], 1'b1};
      end else begin
        remainder_q <= {remainder_q[RemW-2:0], dividend_q[NoiseSumW-1]};
        quotient_q  <= {quotient_q[PowerW-2:0], 1'b0};
      end
    end
  end

  // Results
  for (genvar peak = 0; peak < NumPeaks; peak++) begin : g_peak
    assign peaks[peak] = peak_q[peak];
  end

  assign peak_count = 2'(held_q[0]) + 2'(held_q[1]) + 2'(held_q[2]);
  assign noise      = quotient_q;
  assign done       = done_q;

endmodule

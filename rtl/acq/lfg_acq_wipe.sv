// Carrier wipe and decimation of the snapshot, one bin after another
//
// For each bin the wipe reads the snapshot band at eight samples per cycle,
// rotates every sample by the top three bits of its own NCO phase (phase 0 on
// sample 0 of the bin) and sums R consecutive wiped samples into one 3-bit
// decimated sample per part.
module lfg_acq_wipe
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              start,
    input  logic              fast,
    input  logic [ FreqW-1:0] first_word,
    input  logic [ FreqW-1:0] step,
    input  logic [  BinW-1:0] bin_count,
    input  logic [GroupW-1:0] groups,
    output logic              busy,

    output logic                  rd_en,
    output logic [ SnapAddrW-1:0] rd_addr,
    input  logic [SnapEntryW-1:0] rd_data,

    output logic                out_valid,
    output logic [2*QuantW-1:0] out_data,
    output logic                out_last,
    input  logic                out_ready
);

  localparam int unsigned GroupBitsW = 2 * SamplesPerCycle;
  localparam int unsigned PairW = 4;
  localparam int unsigned PairsPerGroup = SamplesPerCycle / 2;
  localparam int unsigned OutCountW = 3;
  localparam logic [3:0] LastGroupInEntry = 4'(GroupsPerEntry - 1);
  localparam int unsigned SplitPhases = 5;
  localparam logic [2:0] SplitMid = 3'd2;
  localparam logic [2:0] SplitEnd = 3'd4;
  localparam logic [2:0] LastSplitPhase = 3'(SplitPhases - 1);
  localparam int unsigned ShiftSlow = 3;
  localparam int unsigned ShiftFast = 1;

  typedef enum logic [1:0] {
    WIPE_IDLE,
    WIPE_SETUP,
    WIPE_PRIME,
    WIPE_RUN
  } wipe_state_e;

  typedef logic signed [WipeSumW-1:0] wsum_t;

  wipe_state_e                                     state_q;
  logic        [           BinW-1:0]               bin_q;
  logic        [         GroupW-1:0]               left_q;
  logic                                            last_q;
  logic        [                3:0]               group_in_entry_q;
  logic        [      SnapAddrW-1:0]               entry_q;
  logic        [     SnapEntryW-1:0]               cur_q;
  logic        [     SnapEntryW-1:0]               fetch_q;
  logic                                            pend_q;
  logic        [          FreqW-1:0]               word_q;
  logic        [          FreqW-1:0]               next_word_q;
  logic        [          FreqW-1:0]               word_copy_q;
  logic        [         PhaseW-1:0]               base_q;
  logic        [SamplesPerCycle-1:0][  PhaseW-1:0] multiple_q;
  logic        [                2:0]               split_q;
  logic                                            adv;
  logic                                            feed;

  // Stage 1: per-sample phase
  logic                                            s1_valid_q;
  logic        [     GroupBitsW-1:0]               s1_bits_q;
  logic        [SamplesPerCycle-1:0][WipeIdxW-1:0] s1_idx_q;
  logic        [                2:0]               s1_split_q;
  logic                                            s1_last_q;

  // Stage 2: wiped pairs
  logic                                            s2_valid_q;
  logic signed [          PairW-1:0]               s2_pair_i_q      [PairsPerGroup];
  logic signed [          PairW-1:0]               s2_pair_q_q      [PairsPerGroup];
  logic        [                2:0]               s2_split_q;
  logic                                            s2_last_q;

  // Stage 3: decimation and output register
  wsum_t                                           acc_i_q;
  wsum_t                                           acc_q_q;
  logic        [  PairsPerGroup-1:0][2*QuantW-1:0] out_q;
  logic        [      OutCountW-1:0]               out_count_q;
  logic                                            out_last_q;
  wsum_t                                           half_i;
  wsum_t                                           half_q;
  wsum_t                                           whole_i;
  wsum_t                                           whole_q;

  // Wipe table
  function automatic logic signed [2:0] table_cos(input logic [WipeIdxW-1:0] index);
    case (index)
      3'd0, 3'd7: return 3'sd2;
      3'd1, 3'd6: return 3'sd1;
      3'd2, 3'd5: return -3'sd1;
      default:    return -3'sd2;
    endcase
  endfunction

  function automatic logic signed [2:0] table_sin(input logic [WipeIdxW-1:0] index);
    case (index)
      3'd1, 3'd2: return 3'sd2;
      3'd0, 3'd3: return 3'sd1;
      3'd4, 3'd7: return -3'sd1;
      default:    return -3'sd2;
    endcase
  endfunction

  function automatic logic [QuantW-1:0] quantize(input wsum_t value, input logic use_fast);
    wsum_t shifted;
    shifted = use_fast ? (value >>> ShiftFast) : (value >>> ShiftSlow);
    if (shifted > 7'sd3) begin
      return 3'sd3;
    end else if (shifted < -7'sd4) begin
      return -3'sd4;
    end
    return shifted[QuantW-1:0];
  endfunction

  // Group feed
  assign adv  = (out_count_q == '0) || ((out_count_q == OutCountW'(1)) && out_ready);
  assign feed = (state_q == WIPE_RUN) && adv;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= WIPE_IDLE;
      bin_q   <= '0;
      pend_q  <= 1'b0;
    end else begin
      pend_q <= rd_en;
      unique case (state_q)
        WIPE_IDLE: begin
          if (start) begin
            state_q <= WIPE_SETUP;
            bin_q   <= '0;
          end
        end
        WIPE_SETUP: state_q <= WIPE_PRIME;
        WIPE_PRIME: begin
          state_q <= WIPE_RUN;
        end
        WIPE_RUN: begin
          if (feed) begin
            if (last_q) begin
              bin_q   <= bin_q + 1'b1;
              state_q <= (bin_q == bin_count - 1'b1) ? WIPE_IDLE : WIPE_SETUP;
            end
          end
        end
        default: state_q <= WIPE_IDLE;
      endcase
    end
  end

  // Bin word, sample multiples and snapshot entries
  always_ff @(posedge clk) begin
    if (state_q == WIPE_IDLE && start) begin
      word_q <= first_word;
    end else if (feed && last_q) begin
      word_q <= next_word_q;
    end
    next_word_q <= word_q + step;
    if (state_q == WIPE_PRIME) begin
      left_q <= groups - 1'b1;
      last_q <= groups == GroupW'(1);
    end else if (feed) begin
      left_q <= left_q - 1'b1;
      last_q <= left_q == GroupW'(1);
    end
    // The multiples follow a copy of the word freely, which keeps their adds
    // off the word's own fan-out. They settle by the end of the prime cycle.
    word_copy_q   <= word_q;
    multiple_q[0] <= '0;
    multiple_q[1] <= word_copy_q;
    multiple_q[2] <= word_copy_q << 1;
    multiple_q[3] <= (word_copy_q << 1) + word_copy_q;
    multiple_q[4] <= word_copy_q << 2;
    multiple_q[5] <= (word_copy_q << 2) + word_copy_q;
    multiple_q[6] <= (word_copy_q << 2) + (word_copy_q << 1);
    multiple_q[7] <= (word_copy_q << 3) - word_copy_q;
    if (state_q == WIPE_SETUP) begin
      base_q  <= '0;
      entry_q <= SnapAddrW'(1);
      split_q <= '0;
    end
    if (state_q == WIPE_PRIME) begin
      cur_q            <= rd_data;
      entry_q          <= entry_q + 1'b1;
      group_in_entry_q <= '0;
    end
    if (pend_q) begin
      fetch_q <= rd_data;
    end
    if (feed) begin
      base_q           <= base_q + (word_q << 3);
      split_q          <= (split_q == LastSplitPhase) ? '0 : split_q + 1'b1;
      group_in_entry_q <= group_in_entry_q + 1'b1;
      if (group_in_entry_q == LastGroupInEntry) begin
        cur_q   <= fetch_q;
        entry_q <= entry_q + 1'b1;
      end else begin
        cur_q <= cur_q >> GroupBitsW;
      end
    end
  end

  assign rd_en   = (state_q == WIPE_SETUP) || (state_q == WIPE_PRIME)
      || (feed && group_in_entry_q == LastGroupInEntry && entry_q < SnapAddrW'(SnapEntries));
  assign rd_addr = (state_q == WIPE_SETUP) ? '0 : entry_q;
  assign busy = state_q != WIPE_IDLE;

  // Stage 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (adv) begin
      s1_valid_q <= feed;
    end
  end

  always_ff @(posedge clk) begin
    if (feed) begin
      s1_bits_q  <= cur_q[GroupBitsW-1:0];
      s1_split_q <= fast ? '0 : split_q;
      s1_last_q  <= last_q;
      for (int sample = 0; sample < SamplesPerCycle; sample ++) begin
        s1_idx_q[sample] <= 3'((base_q + multiple_q[sample]) >> (PhaseW - WipeIdxW));
      end
    end
  end

  // Stage 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (adv) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [2:0] cos_value;
    logic signed [2:0] sin_value;
    logic signed [2:0] sign_i;
    logic signed [2:0] sign_q;
    logic signed [PairW-1:0] wipe_i[SamplesPerCycle];
    logic signed [PairW-1:0] wipe_q[SamplesPerCycle];
    if (adv && s1_valid_q) begin
      for (int sample = 0; sample < SamplesPerCycle; sample ++) begin
        cos_value = table_cos(s1_idx_q[sample]);
        sin_value = table_sin(s1_idx_q[sample]);
        sign_i = s1_bits_q[2*sample] ? -3'sd1 : 3'sd1;
        sign_q = s1_bits_q[2*sample+1] ? -3'sd1 : 3'sd1;
        wipe_i[sample] = PairW'(sign_i * cos_value) + PairW'(sign_q * sin_value);
        wipe_q[sample] = PairW'(sign_q * cos_value) - PairW'(sign_i * sin_value);
      end
      for (int pair = 0; pair < PairsPerGroup; pair++) begin
        s2_pair_i_q[pair] <= wipe_i[2*pair] + wipe_i[2*pair+1];
        s2_pair_q_q[pair] <= wipe_q[2*pair] + wipe_q[2*pair+1];
      end
      s2_split_q <= s1_split_q;
      s2_last_q  <= s1_last_q;
    end
  end

  // Stage 3. R is 20 at 1.023 Mchip/s, so a group of eight holds at most one
  // decimated boundary. At 10.23 Mchip/s R is 2 and a group gives four
  // samples, and the stall from the output register throttles the wipe to the
  // array rate.
  assign half_i  = WipeSumW'(s2_pair_i_q[0]) + WipeSumW'(s2_pair_i_q[1]);
  assign half_q  = WipeSumW'(s2_pair_q_q[0]) + WipeSumW'(s2_pair_q_q[1]);
  assign whole_i = half_i + WipeSumW'(s2_pair_i_q[2]) + WipeSumW'(s2_pair_i_q[3]);
  assign whole_q = half_q + WipeSumW'(s2_pair_q_q[2]) + WipeSumW'(s2_pair_q_q[3]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count_q <= '0;
      acc_i_q     <= '0;
      acc_q_q     <= '0;
      out_last_q  <= 1'b0;
    end else begin
      if (out_count_q != '0 && out_ready) begin
        out_count_q <= out_count_q - 1'b1;
        out_q       <= out_q >> (2 * QuantW);
      end
      if (start) begin
        acc_i_q <= '0;
        acc_q_q <= '0;
      end
      if (adv && s2_valid_q) begin
        out_last_q <= s2_last_q;
        if (fast) begin
          for (int pair = 0; pair < PairsPerGroup; pair++) begin
            out_q[pair] <= {
              quantize(WipeSumW'(s2_pair_q_q[pair]), 1'b1),
              quantize(WipeSumW'(s2_pair_i_q[pair]), 1'b1)
            };
          end
          out_count_q <= OutCountW'(PairsPerGroup);
        end else if (s2_split_q == SplitMid) begin
          out_q[0]    <= {quantize(acc_q_q + half_q, 1'b0), quantize(acc_i_q + half_i, 1'b0)};
          out_count_q <= OutCountW'(1);
          acc_i_q     <= whole_i - half_i;
          acc_q_q     <= whole_q - half_q;
        end else if (s2_split_q == SplitEnd) begin
          out_q[0]    <= {quantize(acc_q_q + whole_q, 1'b0), quantize(acc_i_q + whole_i, 1'b0)};
          out_count_q <= OutCountW'(1);
          acc_i_q     <= '0;
          acc_q_q     <= '0;
        end else begin
          acc_i_q <= acc_i_q + whole_i;
          acc_q_q <= acc_q_q + whole_q;
        end
      end
    end
  end

  assign out_valid = out_count_q != '0;
  assign out_data  = out_q[0];
  assign out_last  = out_last_q && (out_count_q == OutCountW'(1));

endmodule

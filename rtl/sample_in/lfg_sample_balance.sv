// Sign-balance monitor: positive sign-I and sign-Q counts per band over 2^N words
//
// Every word pair written to the rings passes a three-stage pipeline: zero
// counts of 8-bit groups, their sum per word, then the window accumulators. A
// window ends after 2^N words and its totals are held until the next one ends.
module lfg_sample_balance
  import lfg_pkg::*;
#(
    parameter int unsigned WindowLogW = 5,
    parameter int unsigned CountW = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                             word_valid,
    input logic [  NumBands-1:0][WordW-1:0] word,
    input logic [WindowLogW-1:0]            window_log,
    input logic                             restart,

    output logic [NumBands-1:0][CountW-1:0] count_i,
    output logic [NumBands-1:0][CountW-1:0] count_q,
    output logic [  CountW-1:0]             windows
);

  localparam int unsigned WindowLogMax = 20;
  localparam int unsigned WordCountW = WindowLogMax + 1;
  localparam int unsigned GroupW = 8;
  localparam int unsigned Groups = SamplesPerWord / GroupW;
  localparam int unsigned GroupCountW = $clog2(GroupW + 1);
  localparam int unsigned WordSumW = $clog2(SamplesPerWord + 1);
  localparam int unsigned NumCounts = 2 * NumBands;

  logic [ NumCounts-1:0][SamplesPerWord-1:0]                  positive;
  logic [ NumCounts-1:0][        Groups-1:0][GroupCountW-1:0] group_count;
  logic [ NumCounts-1:0][        Groups-1:0][GroupCountW-1:0] group_count_q;
  logic [ NumCounts-1:0][      WordSumW-1:0]                  word_sum;
  logic [ NumCounts-1:0][      WordSumW-1:0]                  word_sum_q;
  logic [ NumCounts-1:0][        CountW-1:0]                  total_q;
  logic [ NumCounts-1:0][        CountW-1:0]                  total_next;
  logic [ NumCounts-1:0][        CountW-1:0]                  held_q;
  logic                                                       group_valid_q;
  logic                                                       sum_valid_q;
  logic [WordCountW-1:0]                                      word_count_q;
  logic [WordCountW-1:0]                                      window_last;
  logic                                                       window_end;
  logic [    CountW-1:0]                                      windows_q;

  // Positive samples have a sign bit of 0
  for (genvar band = 0; band < NumBands; band++) begin : g_split
    for (genvar sample = 0; sample < SamplesPerWord; sample ++) begin : g_sample
      assign positive[2*band][sample]   = !word[band][2*sample];
      assign positive[2*band+1][sample] = !word[band][2*sample+1];
    end
  end

  // Group counts
  always_comb begin
    for (int sum = 0; sum < NumCounts; sum++) begin
      for (int group = 0; group < Groups; group++) begin
        group_count[sum][group] = '0;
        for (int bit_index = 0; bit_index < GroupW; bit_index++) begin
          group_count[sum][group] += GroupCountW'(positive[sum][group*GroupW+bit_index]);
        end
      end
    end
  end

  // Word sums
  always_comb begin
    for (int sum = 0; sum < NumCounts; sum++) begin
      word_sum[sum] = '0;
      for (int group = 0; group < Groups; group++) begin
        word_sum[sum] += WordSumW'(group_count_q[sum][group]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      group_valid_q <= 1'b0;
      sum_valid_q   <= 1'b0;
    end else begin
      group_valid_q <= word_valid;
      sum_valid_q   <= group_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      group_count_q <= group_count;
    end
    if (group_valid_q) begin
      word_sum_q <= word_sum;
    end
  end

  // Window accumulation. A restart (a write of the window length) clears the
  // window in progress together with any word still in the pipeline.
  always_comb begin
    for (int bit_index = 0; bit_index < WordCountW; bit_index++) begin
      window_last[bit_index] = bit_index < int'(window_log);
    end
  end

  assign window_end = sum_valid_q && (word_count_q == window_last);

  for (genvar sum = 0; sum < NumCounts; sum++) begin : g_total
    assign total_next[sum] = total_q[sum] + CountW'(word_sum_q[sum]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_count_q <= '0;
      total_q      <= '0;
      held_q       <= '0;
      windows_q    <= '0;
    end else if (restart) begin
      word_count_q <= '0;
      total_q      <= '0;
    end else if (window_end) begin
      word_count_q <= '0;
      total_q      <= '0;
      held_q       <= total_next;
      windows_q    <= windows_q + 1'b1;
    end else if (sum_valid_q) begin
      word_count_q <= word_count_q + 1'b1;
      total_q      <= total_next;
    end
  end

  for (genvar band = 0; band < NumBands; band++) begin : g_out
    assign count_i[band] = held_q[2*band];
    assign count_q[band] = held_q[2*band+1];
  end

  assign windows = windows_q;

endmodule

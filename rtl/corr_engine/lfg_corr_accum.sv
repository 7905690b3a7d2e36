// Wipe, tap products, split adder trees and 24-bit accumulators of the correlator engine
//
// The fifth stage wipes the eight samples and multiplies them by the five
// replicas, the sixth finishes the adder trees and the seventh adds the sums
// into the accumulators, which saturate. A period that ends inside a group is
// split exactly at the dump sample.
module lfg_corr_accum
  import lfg_pkg::*;
  import lfg_corr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input slot_t [NumSlots-1:0] slots,

    // Group from the fourth stage
    input logic                                     s5_valid,
    input logic                                     s5_first,
    input logic                                     s5_last,
    input logic                                     s5_tag,
    input logic [     GroupBitsW-1:0]               s5_samples,
    input logic [SamplesPerCycle-1:0][WipeBinW-1:0] s5_wipe,
    input logic [SamplesPerCycle-1:0][ NumTaps-1:0] s5_replica,
    input logic [SamplesPerCycle-1:0]               s5_dump_side,
    input logic                                     s5_latch,
    input logic [          LaneW-1:0]               s5_lane,

    // Group in the seventh stage
    output logic                         s7_valid,
    output logic                         s7_first,
    output logic                         s7_last,
    output logic                         s7_tag,
    output logic                         s7_dump,
    output logic                         s7_latch,
    output logic                         s7_latch_first,
    output logic [NumSums-1:0][AccW-1:0] s7_dump_sums,
    output logic [NumSums-1:0][AccW-1:0] s7_acc_next
);

  localparam int unsigned NumPairs = SamplesPerCycle / 2;

  // Stage 5: dump split, products, first tree level. Products of samples
  // before the dump sample go to the old tree, and those at or after it to the
  // new tree.
  logic                                                       dumped_q;
  logic                                                       dumped_before;
  logic                                                       dump5;
  logic        [SamplesPerCycle-1:0]                          new_side;
  logic        [SamplesPerCycle-1:0][         1:0][ProdW-1:0] wiped;
  logic signed [          ProdW-1:0]                          product;
  logic        [        NumSums-1:0][NumPairs-1:0][PairW-1:0] old_pair5;
  logic        [        NumSums-1:0][NumPairs-1:0][PairW-1:0] new_pair5;

  always_comb begin
    dumped_before = dumped_q && !s5_first;
    dump5 = s5_valid && !dumped_before && (|s5_dump_side);
    new_side = dump5 ? s5_dump_side : '0;
    old_pair5 = '0;
    new_pair5 = '0;
    for (int lane = 0; lane < SamplesPerCycle; lane++) begin
      wiped[lane] = wipe(
        s5_samples[2*lane],
        s5_samples[2*lane+1],
        s5_samples[GroupSignW+2*lane],
        s5_samples[GroupSignW+2*lane+1],
        s5_wipe[lane]
      );
      for (int sum = 0; sum < NumSums; sum++) begin
        product = s5_replica[lane][sum/2] ? -$signed(wiped[lane][sum%2]) :
            $signed(wiped[lane][sum%2]);
        if (new_side[lane]) begin
          new_pair5[sum][lane/2] = new_pair5[sum][lane/2] + PairW'(product);
        end else begin
          old_pair5[sum][lane/2] = old_pair5[sum][lane/2] + PairW'(product);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dumped_q <= 1'b0;
    end else if (s5_valid) begin
      dumped_q <= dumped_before || dump5;
    end
  end

  logic                                        s6_valid_q;
  logic                                        s6_first_q;
  logic                                        s6_last_q;
  logic                                        s6_tag_q;
  logic                                        s6_dump_q;
  logic                                        s6_latch_q;
  logic                                        s6_latch_first_q;
  logic [NumSums-1:0][NumPairs-1:0][PairW-1:0] s6_old_pair_q;
  logic [NumSums-1:0][NumPairs-1:0][PairW-1:0] s6_new_pair_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid;
    end
  end

  // A latch before the dump sample in the same group goes out first
  always_ff @(posedge clk) begin
    if (s5_valid) begin
      s6_first_q <= s5_first;
      s6_last_q <= s5_last;
      s6_tag_q <= s5_tag;
      s6_dump_q <= dump5;
      s6_latch_q <= s5_latch;
      s6_latch_first_q <= s5_latch && dump5 && !s5_dump_side[s5_lane];
      s6_old_pair_q <= old_pair5;
      s6_new_pair_q <= new_pair5;
    end
  end

  // Stage 6: rest of the trees
  function automatic logic [GroupSumW-1:0] quad_sum(input logic [NumPairs-1:0][PairW-1:0] pair);
    logic signed [GroupSumW-2:0] low;
    logic signed [GroupSumW-2:0] high;
    low  = (GroupSumW - 1)'($signed(pair[0])) + (GroupSumW - 1)'($signed(pair[1]));
    high = (GroupSumW - 1)'($signed(pair[2])) + (GroupSumW - 1)'($signed(pair[3]));
    return GroupSumW'(low) + GroupSumW'(high);
  endfunction

  logic [NumSums-1:0][GroupSumW-1:0] old_sum6;
  logic [NumSums-1:0][GroupSumW-1:0] new_sum6;

  always_comb begin
    for (int sum = 0; sum < NumSums; sum++) begin
      old_sum6[sum] = quad_sum(s6_old_pair_q[sum]);
      new_sum6[sum] = quad_sum(s6_new_pair_q[sum]);
    end
  end

  logic                              s7_valid_q;
  logic                              s7_first_q;
  logic                              s7_last_q;
  logic                              s7_tag_q;
  logic                              s7_dump_q;
  logic                              s7_latch_q;
  logic                              s7_latch_first_q;
  logic [NumSums-1:0][GroupSumW-1:0] s7_old_sum_q;
  logic [NumSums-1:0][GroupSumW-1:0] s7_new_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s6_valid_q) begin
      s7_first_q <= s6_first_q;
      s7_last_q <= s6_last_q;
      s7_tag_q <= s6_tag_q;
      s7_dump_q <= s6_dump_q;
      s7_latch_q <= s6_latch_q;
      s7_latch_first_q <= s6_latch_first_q;
      s7_old_sum_q <= old_sum6;
      s7_new_sum_q <= new_sum6;
    end
  end

  // Stage 7: accumulators. In the dump group the old sums leave as the dump
  // and the accumulators restart from the new sums. The burst's start sums
  // are loaded while its first group is in stage 6, so no select sits in
  // front of the 24-bit adds. The group then in stage 7 belongs to an earlier
  // burst, and its sums leave through the outputs only.
  //
  // An add overflows only when both operands have one sign and the result
  // the other, and the result then takes the limit of the operands' sign. A
  // group sum never exceeds 1,632, so the sum after a dump needs no limit.
  logic [NumSums-1:0][AccW-1:0] acc_q;
  logic [NumSums-1:0][AccW-1:0] raw_total;
  logic [NumSums-1:0]           overflow;
  logic [NumSums-1:0][AccW-1:0] old_total;
  logic [NumSums-1:0][AccW-1:0] acc_next;

  always_comb begin
    for (int sum = 0; sum < NumSums; sum++) begin
      raw_total[sum] = acc_q[sum] + AccW'($signed(s7_old_sum_q[sum]));
      overflow[sum] = (acc_q[sum][AccW-1] == s7_old_sum_q[sum][GroupSumW-1]) &&
          (raw_total[sum][AccW-1] != acc_q[sum][AccW-1]);
      old_total[sum] = !overflow[sum] ? raw_total[sum] : (acc_q[sum][AccW-1] ? AccMin : AccMax);
      acc_next[sum] = s7_dump_q ? AccW'($signed(s7_new_sum_q[sum])) : old_total[sum];
    end
  end

  always_ff @(posedge clk) begin
    if (s6_valid_q && s6_first_q) begin
      acc_q <= slots[s6_tag_q].acc;
    end else if (s7_valid_q) begin
      acc_q <= acc_next;
    end
  end

  assign s7_valid = s7_valid_q;
  assign s7_first = s7_first_q;
  assign s7_last = s7_last_q;
  assign s7_tag = s7_tag_q;
  assign s7_dump = s7_dump_q;
  assign s7_latch = s7_latch_q;
  assign s7_latch_first = s7_latch_first_q;
  assign s7_dump_sums = old_total;
  assign s7_acc_next = acc_next;

endmodule

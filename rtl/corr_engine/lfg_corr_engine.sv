// Correlator engine: eight samples of one channel per cycle, one 512-sample burst in 64 cycles
//
// Descriptors land in two slots, so the next burst is taken and its constants
// are formed while the current one runs. A group of eight samples passes seven
// stages, and the accumulators split at the dump sample.
module lfg_corr_engine
  import lfg_pkg::*;
  import lfg_corr_pkg::*;
#(
    // The engine number only names the instance in the checker's messages
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned EngineId = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    lfg_burst_if.engine burst,
    lfg_evt_if.engine   evt
);

  // Slots
  slot_t          [ NumSlots-1:0] slot_q;
  burst_samples_t [ NumSlots-1:0] samples_q;
  burst_const_t   [ NumSlots-1:0] const_q;
  logic           [ NumSlots-1:0] slot_valid_q;
  logic           [ NumSlots-1:0] slot_ready_q;
  logic                           write_slot_q;
  logic                           desc_ready_q;
  logic                           accept;
  slot_t                          incoming;

  // Issue
  logic                           run_q;
  logic           [   GroupW-1:0] group_q;
  logic                           run_slot_q;
  logic                           next_slot_q;
  logic                           start;

  // Setup
  logic                           setup_go_q;
  logic                           setup_tag_q;
  logic           [    FreqW-1:0] setup_car_fw_q;
  logic           [    FreqW-1:0] setup_code_fw_q;
  logic           [   PhaseW-1:0] setup_car_phase_q;
  logic           [CodeFracW-1:0] setup_code_frac_q;
  logic           [   CycleW-1:0] setup_car_cycles_q;
  logic           [ SpacingW-1:0] setup_spacing_q;
  logic           [  PeriodW-1:0] setup_period_q;
  logic           [   EpochW-1:0] setup_epoch_q;
  logic                           setup_latch_q;
  logic           [    LaneW-1:0] setup_latch_lane_q;
  logic                           setup_wrap_q;
  logic           [  WinOffW-1:0] setup_wrap_off_q;
  logic           [    FreqW-1:0] setup_sw_code_fw_q;
  logic           [ SpacingW-1:0] setup_sw_spacing_q;
  mix_sel_t                       setup_mix_sel_q;
  logic                           setup_valid;
  logic                           setup_tag;
  burst_const_t                   setup_const;

  // Write-back
  logic                           wb_valid;
  logic                           wb_tag;

  assign accept = burst.desc_valid && burst.desc_ready;

  always_comb begin
    incoming.chan = burst.desc.chan;
    incoming.bank = burst.desc.bank;
    incoming.car_cycles = burst.desc.st.car_cycles;
    incoming.car_phase = burst.desc.st.car_phase;
    incoming.code_frac = burst.desc.st.code_frac;
    incoming.period = burst.desc.st.code.period;
    incoming.chip = burst.desc.st.code.chip;
    incoming.acc = burst.desc.st.acc;
    incoming.next_epoch = burst.desc.st.next_epoch;
    incoming.partial = burst.desc.st.partial;
    incoming.words = burst.desc.words;
    incoming.spacing = burst.desc.spacing;
    incoming.boc = burst.desc.boc;
    incoming.latch = burst.desc.latch;
    incoming.latch_off = burst.desc.latch_off;
    incoming.chips = burst.desc.window.chips;
    incoming.wrap = burst.desc.window.wrap;
    incoming.wrap_off = burst.desc.window.wrap_off;
    incoming.next_code = burst.desc.window.next;
    incoming.switched = burst.desc.window.switched;
    incoming.old_next = burst.desc.window.old_next;
    incoming.new_prev = burst.desc.window.new_prev;
    incoming.sw_bank = burst.desc.sw.bank;
    incoming.sw_spacing = burst.desc.sw_spacing;
    incoming.sw_boc = burst.desc.sw_boc;
    incoming.sw_code_fw = burst.desc.sw_code_fw;
    incoming.sw_rate = burst.desc.window.switched ? burst.desc.sw_rate : RATE_SAME;
    incoming.rate_sw = burst.desc.window.switched && (burst.desc.sw_rate != RATE_SAME) &&
        !burst.desc.window.sw_sample[SampleInBlockW];
    incoming.sw_sample = burst.desc.window.switched ? burst.desc.window.sw_sample :
        (SampleInBlockW + 1)'(SamplesPerBlock);
    incoming.two_bit = burst.desc.two_bit;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_q[write_slot_q] <= incoming;
      samples_q[write_slot_q] <= burst.samples;
    end
    if (setup_valid) begin
      const_q[setup_tag] <= setup_const;
    end
  end

  // The setup stages take their inputs from a copy made at accept, which
  // keeps the slot select and its fan-out ahead of the 32-bit carries. The
  // switch lane picks the operands of the chip-rate change products here too.
  always_ff @(posedge clk) begin
    if (accept) begin
      setup_car_fw_q     <= incoming.words.car_fw;
      setup_code_fw_q    <= incoming.words.code_fw;
      setup_car_phase_q  <= incoming.car_phase;
      setup_code_frac_q  <= incoming.code_frac;
      setup_car_cycles_q <= incoming.car_cycles;
      setup_spacing_q    <= incoming.spacing;
      setup_period_q     <= incoming.period;
      setup_epoch_q      <= incoming.next_epoch;
      setup_latch_q      <= incoming.latch;
      setup_latch_lane_q <= incoming.latch_off[LaneW-1:0];
      setup_wrap_q       <= incoming.wrap;
      setup_wrap_off_q   <= incoming.wrap_off;
      setup_sw_code_fw_q <= incoming.sw_code_fw;
      setup_sw_spacing_q <= incoming.sw_spacing;
      setup_mix_sel_q    <= mix_select(incoming.sw_sample[LaneW-1:0]);
    end
  end

  // Slot state. A slot is taken at accept, ready once its constants are
  // written, and free again at its write-back.
  logic [NumSlots-1:0] slot_valid_d;
  logic                write_slot_d;

  always_comb begin
    slot_valid_d = slot_valid_q;
    write_slot_d = write_slot_q;
    if (accept) begin
      slot_valid_d[write_slot_q] = 1'b1;
      write_slot_d = !write_slot_q;
    end
    if (wb_valid) begin
      slot_valid_d[wb_tag] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_ready_q <= '0;
      write_slot_q <= 1'b0;
      desc_ready_q <= 1'b0;
      setup_go_q   <= 1'b0;
      setup_tag_q  <= 1'b0;
    end else begin
      slot_valid_q <= slot_valid_d;
      write_slot_q <= write_slot_d;
      desc_ready_q <= !slot_valid_d[write_slot_d];
      setup_go_q   <= accept;
      setup_tag_q  <= write_slot_q;
      if (setup_valid) begin
        slot_ready_q[setup_tag] <= 1'b1;
      end
      if (start) begin
        slot_ready_q[next_slot_q] <= 1'b0;
      end
    end
  end

  // The ready comes straight from its register, to keep the core reset's
  // fan-out off the scheduler's handover path, so it falls one cycle into a
  // reset. A descriptor offered in that cycle is dropped with the slots, and
  // the scheduler, on the same reset, drops it too.
  assign burst.desc_ready = desc_ready_q;

  lfg_corr_setup u_setup (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (setup_go_q),
      .in_tag    (setup_tag_q),
      .car_fw    (setup_car_fw_q),
      .code_fw   (setup_code_fw_q),
      .spacing   (setup_spacing_q),
      .car_cycles(setup_car_cycles_q),
      .car_phase (setup_car_phase_q),
      .code_frac (setup_code_frac_q),
      .period    (setup_period_q),
      .next_epoch(setup_epoch_q),
      .latch     (setup_latch_q),
      .latch_lane(setup_latch_lane_q),
      .wrap      (setup_wrap_q),
      .wrap_off  (setup_wrap_off_q),
      .sw_code_fw(setup_sw_code_fw_q),
      .sw_spacing(setup_sw_spacing_q),
      .mix_sel   (setup_mix_sel_q),
      .out_valid (setup_valid),
      .out_tag   (setup_tag),
      .out_const (setup_const)
  );

  // Group issue. A burst starts only in a cycle with no group issuing, which
  // leaves one idle cycle between bursts. That gap lets the hold register
  // drain before the next burst's first events.
  assign start = !run_q && slot_ready_q[next_slot_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      group_q <= '0;
      run_slot_q <= 1'b0;
      next_slot_q <= 1'b0;
    end else if (start) begin
      run_q <= 1'b1;
      group_q <= '0;
      run_slot_q <= next_slot_q;
      next_slot_q <= !next_slot_q;
    end else if (run_q) begin
      group_q <= group_q + GroupW'(1);
      if (group_q == LastGroup) begin
        run_q <= 1'b0;
      end
    end
  end

  assign burst.busy = run_q;

  // Datapath: NCO group bases, sample phases, tap fractions, chip selection,
  // wipe and products, adder trees and accumulators. Events leave one stage
  // later in sample order, and the write-back three cycles after the last
  // group frees the slot.
  logic                                             s5_valid;
  logic                                             s5_first;
  logic                                             s5_last;
  logic                                             s5_tag;
  logic        [     GroupBitsW-1:0]                s5_samples;
  logic        [SamplesPerCycle-1:0][ WipeBinW-1:0] s5_wipe;
  logic        [SamplesPerCycle-1:0][  NumTaps-1:0] s5_replica;
  logic        [SamplesPerCycle-1:0]                s5_dump_side;
  logic                                             s5_latch;
  logic        [          LaneW-1:0]                s5_lane;
  latch_part_t [       NumSlots-1:0]                latch_parts;
  logic        [       NumSlots-1:0][CodeFracW-1:0] run_end_frac;

  lfg_corr_front u_front (
      .clk         (clk),
      .rst_n       (rst_n),
      .slots       (slot_q),
      .consts      (const_q),
      .samples     (samples_q),
      .start       (start),
      .start_tag   (next_slot_q),
      .s1_valid    (run_q),
      .s1_first    (group_q == '0),
      .s1_last     (group_q == LastGroup),
      .s1_tag      (run_slot_q),
      .s1_group    (group_q),
      .s5_valid    (s5_valid),
      .s5_first    (s5_first),
      .s5_last     (s5_last),
      .s5_tag      (s5_tag),
      .s5_samples  (s5_samples),
      .s5_wipe     (s5_wipe),
      .s5_replica  (s5_replica),
      .s5_dump_side(s5_dump_side),
      .s5_latch    (s5_latch),
      .s5_lane     (s5_lane),
      .latch_parts (latch_parts),
      .run_end_frac(run_end_frac)
  );

  logic                         s7_valid;
  logic                         s7_first;
  logic                         s7_last;
  logic                         s7_tag;
  logic                         s7_dump;
  logic                         s7_latch;
  logic                         s7_latch_first;
  logic [NumSums-1:0][AccW-1:0] s7_dump_sums;
  logic [NumSums-1:0][AccW-1:0] s7_acc_next;

  lfg_corr_accum u_accum (
      .clk           (clk),
      .rst_n         (rst_n),
      .slots         (slot_q),
      .s5_valid      (s5_valid),
      .s5_first      (s5_first),
      .s5_last       (s5_last),
      .s5_tag        (s5_tag),
      .s5_samples    (s5_samples),
      .s5_wipe       (s5_wipe),
      .s5_replica    (s5_replica),
      .s5_dump_side  (s5_dump_side),
      .s5_latch      (s5_latch),
      .s5_lane       (s5_lane),
      .s7_valid      (s7_valid),
      .s7_first      (s7_first),
      .s7_last       (s7_last),
      .s7_tag        (s7_tag),
      .s7_dump       (s7_dump),
      .s7_latch      (s7_latch),
      .s7_latch_first(s7_latch_first),
      .s7_dump_sums  (s7_dump_sums),
      .s7_acc_next   (s7_acc_next)
  );

  lfg_corr_events u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .slots         (slot_q),
      .consts        (const_q),
      .latch_parts   (latch_parts),
      .run_end_frac  (run_end_frac),
      .s7_valid      (s7_valid),
      .s7_first      (s7_first),
      .s7_last       (s7_last),
      .s7_tag        (s7_tag),
      .s7_dump       (s7_dump),
      .s7_latch      (s7_latch),
      .s7_latch_first(s7_latch_first),
      .s7_dump_sums  (s7_dump_sums),
      .s7_acc_next   (s7_acc_next),
      .evt_valid     (evt.valid),
      .evt           (evt.evt),
      .wb_valid      (wb_valid),
      .wb            (burst.wb),
      .wb_tag        (wb_tag)
  );

  assign burst.wb_valid = wb_valid;

endmodule

// Dump and latch events and the burst write-back of the correlator engine
//
// Events leave one per cycle in sample order, and the write-back pulses three
// cycles after the last group, so it always follows the burst's last event.
// In a burst that switches bank the dump is the switch dump and keeps the old
// bank, while a latch on a sample of the new period carries the new bank.
module lfg_corr_events
  import lfg_pkg::*;
  import lfg_corr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input slot_t        [NumSlots-1:0]                slots,
    input burst_const_t [NumSlots-1:0]                consts,
    input latch_part_t  [NumSlots-1:0]                latch_parts,
    input logic         [NumSlots-1:0][CodeFracW-1:0] run_end_frac,

    // Group in the seventh stage
    input logic                         s7_valid,
    input logic                         s7_first,
    input logic                         s7_last,
    input logic                         s7_tag,
    input logic                         s7_dump,
    input logic                         s7_latch,
    input logic                         s7_latch_first,
    input logic [NumSums-1:0][AccW-1:0] s7_dump_sums,
    input logic [NumSums-1:0][AccW-1:0] s7_acc_next,

    // Event stream
    output logic evt_valid,
    output evt_t evt,

    // Write-back, and the slot it frees
    output logic      wb_valid,
    output burst_wb_t wb,
    output logic      wb_tag
);

  localparam int unsigned WbDelay = 2;

  latch_part_t part7;
  logic        latch_new;
  evt_t        dump_evt;
  evt_t        latch_evt;

  assign part7 = latch_parts[s7_tag];
  assign latch_new = slots[s7_tag].switched &&
      ({1'b0, slots[s7_tag].latch_off} >= slots[s7_tag].sw_sample);

  always_comb begin
    dump_evt = '0;
    dump_evt.kind = EVT_DUMP;
    dump_evt.chan = slots[s7_tag].chan;
    dump_evt.bank = slots[s7_tag].bank;
    dump_evt.p.dump.period = slots[s7_tag].period;
    dump_evt.p.dump.partial = slots[s7_tag].partial;
    dump_evt.p.dump.sums = s7_dump_sums;
    dump_evt.p.dump.sw = slots[s7_tag].switched;
    dump_evt.p.dump.rate = slots[s7_tag].sw_rate;
    dump_evt.p.dump.two_bit = slots[s7_tag].two_bit;

    latch_evt = '0;
    latch_evt.kind = EVT_LATCH;
    latch_evt.chan = slots[s7_tag].chan;
    latch_evt.bank = latch_new ? slots[s7_tag].sw_bank : slots[s7_tag].bank;
    latch_evt.p.latch.core.epoch = slots[s7_tag].next_epoch;
    latch_evt.p.latch.core.car_cycles = part7.car_cycles;
    latch_evt.p.latch.core.car_phase = part7.car_phase;
    latch_evt.p.latch.core.code_period = part7.period;
    latch_evt.p.latch.core.chip = part7.chip;
    latch_evt.p.latch.core.code_frac = part7.code_frac;
    latch_evt.p.latch.core.car_fw = slots[s7_tag].words.car_fw;
    latch_evt.p.latch.core.code_fw = (latch_new && slots[s7_tag].rate_sw &&
        consts[s7_tag].dump_armed) ? slots[s7_tag].sw_code_fw : slots[s7_tag].words.code_fw;
  end

  // Output register and hold. When the dump and the latch fall in one group,
  // the second waits a cycle in the hold register.
  logic new_dump;
  logic new_latch;
  logic evt_valid_q;
  evt_t evt_q;
  logic hold_valid_q;
  evt_t hold_q;

  assign new_dump  = s7_valid && s7_dump;
  assign new_latch = s7_valid && s7_latch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_q  <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      evt_valid_q  <= new_dump || new_latch || hold_valid_q;
      hold_valid_q <= new_dump && new_latch;
    end
  end

  always_ff @(posedge clk) begin
    if (new_dump && new_latch) begin
      evt_q  <= s7_latch_first ? latch_evt : dump_evt;
      hold_q <= s7_latch_first ? dump_evt : latch_evt;
    end else if (new_dump) begin
      evt_q <= dump_evt;
    end else if (new_latch) begin
      evt_q <= latch_evt;
    end else if (hold_valid_q) begin
      evt_q <= hold_q;
    end
  end

  // Write-back
  logic                    burst_dumped_q;
  logic                    burst_latched_q;
  logic                    dumped;
  logic                    latched;
  logic      [WbDelay-1:0] last_q;
  logic                    wb_valid_q;
  logic                    wb_tag_q;
  burst_wb_t               wb_q;

  assign dumped  = s7_dump || (burst_dumped_q && !s7_first);
  assign latched = s7_latch || (burst_latched_q && !s7_first);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_dumped_q <= 1'b0;
      burst_latched_q <= 1'b0;
      last_q <= '0;
      wb_valid_q <= 1'b0;
    end else begin
      if (s7_valid) begin
        burst_dumped_q  <= dumped;
        burst_latched_q <= latched;
      end
      last_q <= {last_q[WbDelay-2:0], s7_valid && s7_last};
      wb_valid_q <= last_q[WbDelay-1];
    end
  end

  always_ff @(posedge clk) begin
    if (s7_valid && s7_last) begin
      wb_tag_q <= s7_tag;
      wb_q.chan <= slots[s7_tag].chan;
      wb_q.st.car_cycles <= consts[s7_tag].end_cycles;
      wb_q.st.car_phase <= consts[s7_tag].end_phase;
      wb_q.st.code_frac <= slots[s7_tag].rate_sw ? run_end_frac[s7_tag] : consts[s7_tag].end_frac;
      wb_q.st.code <= slots[s7_tag].next_code;
      wb_q.st.acc <= s7_acc_next;
      wb_q.st.next_epoch <= consts[s7_tag].epoch_next;
      wb_q.st.partial <= slots[s7_tag].partial && !dumped;
      wb_q.events <= {1'b0, dumped} + {1'b0, latched};
      wb_q.sw_dump <= slots[s7_tag].switched && dumped;
    end
  end

  assign evt_valid = evt_valid_q;
  assign evt = evt_q;
  assign wb_valid = wb_valid_q;
  assign wb = wb_q;
  assign wb_tag = wb_tag_q;

endmodule

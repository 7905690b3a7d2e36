// Proof harness: configuration fields of every sample of the correlator engine, on its selection logic

// The select task proves the checks of the selection logic, and the taps and
// replica tasks assume them as the invariants that task proved
`ifdef CHECK_SELECT
`define INVARIANT assert
`else
`define INVARIANT assume
`endif

module lfg_corr_switch_formal
  import lfg_pkg::*;
  import lfg_corr_pkg::*;
(
    input logic        clk,
    input logic        rst_in,
    input logic        desc_valid,
    input burst_desc_t desc
);

  localparam int unsigned Lanes = SamplesPerCycle;
  localparam int unsigned SampleW = SampleInBlockW + 1;

  // Resets come at any time after the first cycle
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q && rst_in;

  lfg_burst_if burst ();
  lfg_evt_if evt ();

  assign burst.desc_valid = desc_valid;
  assign burst.desc       = desc;
  assign burst.samples    = '0;

  lfg_corr_engine u_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .burst(burst),
      .evt  (evt)
  );

  // The script makes the setup constants and the code and tap positions of
  // stages 3 and 4 free in every cycle, so each check holds for any
  // arithmetic. A mix-up of banks, slots or samples is a wrong select, and
  // an adder has no select input, so the cut cannot hide one. We compare
  // every choice with our own copy of the burst's descriptor and constants,
  // and take the bank from the sample index alone.

  // Descriptor fields that choose something for a sample, as accepted
  typedef struct packed {
    logic [ChanW-1:0]          chan;
    logic                      bank;
    logic                      sw_bank;
    logic [FreqW-1:0]          code_fw;
    logic [FreqW-1:0]          sw_code_fw;
    logic [SpacingW-1:0]       spacing;
    logic [SpacingW-1:0]       sw_spacing;
    logic                      boc;
    logic                      sw_boc;
    logic [WindowChips-1:0]    chips;
    logic                      wrap;
    logic [WinOffW-1:0]        wrap_off;
    logic                      switched;
    logic                      old_next;
    logic                      new_prev;
    rate_change_e              sw_rate;
    logic [SampleW-1:0]        sw_sample;
    logic                      latch;
    logic [SampleInBlockW-1:0] latch_off;
  } desc_ref_t;

  function automatic desc_ref_t take(input burst_desc_t d);
    desc_ref_t r;
    r.chan       = d.chan;
    r.bank       = d.bank;
    r.sw_bank    = d.sw.bank;
    r.code_fw    = d.words.code_fw;
    r.sw_code_fw = d.sw_code_fw;
    r.spacing    = d.spacing;
    r.sw_spacing = d.sw_spacing;
    r.boc        = d.boc;
    r.sw_boc     = d.sw_boc;
    r.chips      = d.window.chips;
    r.wrap       = d.window.wrap;
    r.wrap_off   = d.window.wrap_off;
    r.switched   = d.window.switched;
    r.old_next   = d.window.old_next;
    r.new_prev   = d.window.new_prev;
    r.sw_rate    = d.window.switched ? d.sw_rate : RATE_SAME;
    r.sw_sample  = d.window.switched ? d.window.sw_sample : SampleW'(SamplesPerBlock);
    r.latch      = d.latch;
    r.latch_off  = d.latch_off;
    return r;
  endfunction

  // Sample n belongs to the new bank from the switch sample on
  function automatic logic new_bank(input desc_ref_t d, input logic [SampleW-1:0] sample);
    return d.switched && (sample >= d.sw_sample);
  endfunction

  // The code word changes only in the burst that makes the switch dump
  function automatic logic rate_change(input desc_ref_t d, input logic armed);
    return d.switched && (d.sw_rate != RATE_SAME) && !d.sw_sample[SampleInBlockW] && armed;
  endfunction

  function automatic lane_set_e lane_set(input desc_ref_t d, input logic armed,
                                         input logic [GroupW-1:0] group);
    logic [GroupW-1:0] switch_group;
    switch_group = d.sw_sample[SampleInBlockW-1:LaneW];
    if (!rate_change(d, armed) || (group < switch_group)) begin
      return LANES_OLD;
    end else if (group == switch_group) begin
      return LANES_MIX;
    end
    return LANES_NEW;
  endfunction

  // Slots as we see them
  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_SETUP = 2'd1,
    SLOT_READY = 2'd2,
    SLOT_BUSY  = 2'd3
  } slot_state_e;

  logic accept;
  logic start;
  slot_state_e [NumSlots-1:0] state_q;
  desc_ref_t [NumSlots-1:0] ref_q;
  burst_const_t [NumSlots-1:0] const_ref_q;
  logic write_q;
  logic next_q;
  logic [2:1] setup_valid_q;
  logic [2:1] setup_slot_q;

  assign accept = desc_valid && burst.desc_ready;
  assign start  = u_engine.start;

  // Groups in flight: stage 1 is the issue, stage 7 the accumulators, and
  // stages 8 to 10 the wait of the last group for the write-back
  localparam int unsigned Stages = 10;
  logic [Stages:1] valid_q;
  logic [Stages:1] slot_q;
  logic [Stages:1][GroupW-1:0] group_q;
  logic wb_due;

  assign wb_due = valid_q[Stages] && (group_q[Stages] == LastGroup);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= {NumSlots{SLOT_FREE}};
      write_q       <= 1'b0;
      next_q        <= 1'b0;
      setup_valid_q <= '0;
      valid_q       <= '0;
    end else begin
      setup_valid_q <= {setup_valid_q[1], accept};
      setup_slot_q  <= {setup_slot_q[1], write_q};
      if (accept) begin
        state_q[write_q] <= SLOT_SETUP;
        ref_q[write_q]   <= take(desc);
        write_q          <= !write_q;
      end
      if (setup_valid_q[2]) begin
        state_q[setup_slot_q[2]]     <= SLOT_READY;
        const_ref_q[setup_slot_q[2]] <= u_engine.setup_const;
      end
      if (start) begin
        state_q[next_q] <= SLOT_BUSY;
        next_q          <= !next_q;
      end
      if (wb_due) begin
        state_q[slot_q[Stages]] <= SLOT_FREE;
      end

      // Group issue
      if (start) begin
        valid_q[1] <= 1'b1;
        slot_q[1]  <= next_q;
        group_q[1] <= '0;
      end else if (valid_q[1]) begin
        group_q[1] <= group_q[1] + 1'b1;
        if (group_q[1] == LastGroup) begin
          valid_q[1] <= 1'b0;
        end
      end
      for (int stage = 2; stage <= Stages; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        slot_q[stage]  <= slot_q[stage-1];
        group_q[stage] <= group_q[stage-1];
      end
    end
  end

  // Burst order, slot use and stage tags
  always_comb begin
    if (rst_n) begin
      `INVARIANT(!accept || (state_q[write_q] == SLOT_FREE));
      `INVARIANT(!start || (!valid_q[1] && (state_q[next_q] == SLOT_READY)));
      `INVARIANT(!u_engine.desc_ready_q || (state_q[write_q] == SLOT_FREE));
      `INVARIANT(u_engine.setup_go_q == setup_valid_q[1]);
      `INVARIANT(!setup_valid_q[1] || (u_engine.setup_tag_q == setup_slot_q[1]));
      `INVARIANT(u_engine.setup_valid == setup_valid_q[2]);
      `INVARIANT(!setup_valid_q[2] || (u_engine.setup_tag == setup_slot_q[2]));
      `INVARIANT(u_engine.wb_valid == wb_due);
      `INVARIANT(!wb_due || (u_engine.wb_tag == slot_q[Stages]));

      // Our own bookkeeping, stated so that induction starts from it
      for (int stage = 1; stage <= Stages; stage++) begin
        `INVARIANT(!valid_q[stage] || (state_q[slot_q[stage]] == SLOT_BUSY));
        for (int later = stage + 1; later <= Stages; later++) begin
          if (valid_q[stage] && valid_q[later]) begin
            `INVARIANT(
                (slot_q[stage] == slot_q[later]) ==
                    ({1'b0, group_q[stage]} == {1'b0, group_q[later]} + (GroupW + 1)'(later - stage)));

            // A burst issues its first group at least one cycle after the
            // last group of the burst before
            if (slot_q[stage] != slot_q[later]) begin
              `INVARIANT(
                  {2'b0, group_q[later]} >= {2'b0, group_q[stage]}
                      + (GroupW + 2)'(GroupsPerBurst + 1 - (later - stage)));
            end
          end
        end
      end
      for (int stage = 2; stage <= Stages; stage++) begin
        if (valid_q[stage] && (group_q[stage] != LastGroup)) begin
          `INVARIANT(
              valid_q[stage-1] && (slot_q[stage-1] == slot_q[stage])
                  && (group_q[stage-1] == group_q[stage] + 1'b1));
        end
      end
      for (int slot = 0; slot < NumSlots; slot++) begin
        logic in_flight;
        logic in_setup;
        in_flight = 1'b0;
        for (int stage = 1; stage <= Stages; stage++) begin
          in_flight |= valid_q[stage] && (slot_q[stage] == slot);
        end
        in_setup = (setup_valid_q[1] && (setup_slot_q[1] == slot))
            || (setup_valid_q[2] && (setup_slot_q[2] == slot));
        `INVARIANT((state_q[slot] == SLOT_BUSY) == in_flight);
        `INVARIANT((state_q[slot] == SLOT_SETUP) == in_setup);
      end
      `INVARIANT(!(setup_valid_q[1] && setup_valid_q[2] && (setup_slot_q[1] == setup_slot_q[2])));

      // Slots are written, started and freed in turn, and the youngest
      // group in flight belongs to the burst started last
      begin
        logic younger;
        younger = 1'b0;
        for (int stage = 1; stage <= Stages; stage++) begin
          if (valid_q[stage] && !younger) begin
            `INVARIANT(slot_q[stage] != next_q);
          end
          younger |= valid_q[stage];
        end
      end
      if (state_q[next_q] == SLOT_BUSY) begin
        `INVARIANT((state_q[!next_q] == SLOT_BUSY) && (write_q == next_q));
      end else if (state_q[next_q] == SLOT_FREE) begin
        `INVARIANT((state_q[!next_q] != SLOT_SETUP) && (state_q[!next_q] != SLOT_READY));
        `INVARIANT(write_q == next_q);
      end else if (state_q[!next_q] == SLOT_SETUP || state_q[!next_q] == SLOT_READY) begin
        `INVARIANT(write_q == next_q);
      end else begin
        `INVARIANT(write_q != next_q);
      end

      `INVARIANT(u_engine.write_slot_q == write_q);
      `INVARIANT(u_engine.next_slot_q == next_q);
      for (int slot = 0; slot < NumSlots; slot++) begin
        `INVARIANT(u_engine.slot_valid_q[slot] == (state_q[slot] != SLOT_FREE));
        `INVARIANT(u_engine.slot_ready_q[slot] == (state_q[slot] == SLOT_READY));
      end
      `INVARIANT(u_engine.run_q == valid_q[1]);
      `INVARIANT(u_engine.u_front.s2_valid_q == valid_q[2]);
      `INVARIANT(u_engine.u_front.s3_valid_q == valid_q[3]);
      `INVARIANT(u_engine.u_front.s4_valid_q == valid_q[4]);
      `INVARIANT(u_engine.u_front.s5_valid_q == valid_q[5]);
      `INVARIANT(u_engine.u_accum.s6_valid_q == valid_q[6]);
      `INVARIANT(u_engine.u_accum.s7_valid_q == valid_q[7]);
      `INVARIANT(u_engine.u_events.last_q[0] == (valid_q[8] && (group_q[8] == LastGroup)));
      `INVARIANT(u_engine.u_events.last_q[1] == (valid_q[9] && (group_q[9] == LastGroup)));
      if (valid_q[1]) begin
        `INVARIANT(u_engine.run_slot_q == slot_q[1]);
        `INVARIANT(u_engine.group_q == group_q[1]);
      end
      if (valid_q[2]) begin
        `INVARIANT(u_engine.u_front.s2_tag_q == slot_q[2]);
        `INVARIANT(u_engine.u_front.s2_group_q == group_q[2]);
        `INVARIANT(u_engine.u_front.s2_first_q == (group_q[2] == '0));
        `INVARIANT(u_engine.u_front.s2_last_q == (group_q[2] == LastGroup));
      end
      if (valid_q[3]) begin
        `INVARIANT(u_engine.u_front.s3_tag_q == slot_q[3]);
        `INVARIANT(u_engine.u_front.s3_first_q == (group_q[3] == '0));
        `INVARIANT(u_engine.u_front.s3_last_q == (group_q[3] == LastGroup));
      end
      if (valid_q[4]) begin
        `INVARIANT(u_engine.u_front.s4_tag_q == slot_q[4]);
        `INVARIANT(u_engine.u_front.s4_first_q == (group_q[4] == '0));
        `INVARIANT(u_engine.u_front.s4_last_q == (group_q[4] == LastGroup));
      end
      if (valid_q[5]) begin
        `INVARIANT(u_engine.u_front.s5_tag_q == slot_q[5]);
        `INVARIANT(u_engine.u_front.s5_first_q == (group_q[5] == '0));
        `INVARIANT(u_engine.u_front.s5_last_q == (group_q[5] == LastGroup));
      end
      if (valid_q[6]) begin
        `INVARIANT(u_engine.u_accum.s6_tag_q == slot_q[6]);
        `INVARIANT(u_engine.u_accum.s6_first_q == (group_q[6] == '0));
        `INVARIANT(u_engine.u_accum.s6_last_q == (group_q[6] == LastGroup));
      end
      if (valid_q[7]) begin
        `INVARIANT(u_engine.u_accum.s7_tag_q == slot_q[7]);
        `INVARIANT(u_engine.u_accum.s7_first_q == (group_q[7] == '0));
        `INVARIANT(u_engine.u_accum.s7_last_q == (group_q[7] == LastGroup));
      end
      for (int stage = 8; stage < Stages; stage++) begin
        if (valid_q[stage] && (group_q[stage] == LastGroup)) begin
          `INVARIANT(u_engine.u_events.wb_tag_q == slot_q[stage]);
        end
      end
    end
  end

  // A slot keeps its descriptor and constants from accept to write-back
  always_comb begin
    if (rst_n) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (state_q[slot] != SLOT_FREE) begin
          `INVARIANT(take_slot(u_engine.slot_q[slot]) == ref_q[slot]);
          `INVARIANT(u_engine.slot_q[slot].rate_sw == rate_change(ref_q[slot], 1'b1));
        end
        if ((state_q[slot] == SLOT_READY) || (state_q[slot] == SLOT_BUSY)) begin
          `INVARIANT(u_engine.const_q[slot] == const_ref_q[slot]);
        end
      end
    end
  end

  function automatic desc_ref_t take_slot(input slot_t s);
    desc_ref_t r;
    r.chan       = s.chan;
    r.bank       = s.bank;
    r.sw_bank    = s.sw_bank;
    r.code_fw    = s.words.code_fw;
    r.sw_code_fw = s.sw_code_fw;
    r.spacing    = s.spacing;
    r.sw_spacing = s.sw_spacing;
    r.boc        = s.boc;
    r.sw_boc     = s.sw_boc;
    r.chips      = s.chips;
    r.wrap       = s.wrap;
    r.wrap_off   = s.wrap_off;
    r.switched   = s.switched;
    r.old_next   = s.old_next;
    r.new_prev   = s.new_prev;
    r.sw_rate    = s.sw_rate;
    r.sw_sample  = s.sw_sample;
    r.latch      = s.latch;
    r.latch_off  = s.latch_off;
    return r;
  endfunction

  // The burst's words and chip-rate change as copied at its start
  desc_ref_t run_ref;
  burst_const_t run_const;

  assign run_ref   = ref_q[slot_q[1]];
  assign run_const = const_ref_q[slot_q[1]];

  always_comb begin
    if (rst_n && valid_q[1]) begin
      `INVARIANT(u_engine.u_front.code_fw1 == run_ref.code_fw);
      `INVARIANT(u_engine.u_front.rate_fw1 == run_ref.sw_code_fw);
      `INVARIANT(u_engine.u_front.rate1 == rate_change(run_ref, run_const.dump_armed));
      if (u_engine.u_front.rate1) begin
        `INVARIANT(u_engine.u_front.switch_group1 == run_ref.sw_sample[SampleInBlockW-1:LaneW]);
        `INVARIANT(u_engine.u_front.join_lo1 == run_const.join_lo);
        `INVARIANT(u_engine.u_front.join_hi1 == run_const.join_hi + MulHiW'(run_const.join_carry));
      end
    end
  end

  // Code word of every sample: the lane offsets of its group and the step
  // to the next group, by the group's place against the switch sample
  lane_set_e set1;
  logic [FreqW-1:0] step_lo1;
  logic [MulHiW-1:0] step_hi1;

  always_comb begin
    set1 = lane_set(run_ref, run_const.dump_armed, group_q[1]);
    case (set1)
      LANES_MIX: begin
        step_lo1 = run_const.join_lo;
        step_hi1 = run_const.join_hi + MulHiW'(run_const.join_carry);
      end
      LANES_NEW: begin
        step_lo1 = run_ref.sw_code_fw << 3;
        step_hi1 = run_ref.sw_code_fw[FreqW-1-:MulHiW];
      end
      default: begin
        step_lo1 = run_ref.code_fw << 3;
        step_hi1 = run_ref.code_fw[FreqW-1-:MulHiW];
      end
    endcase
  end

  always_comb begin
    if (rst_n && valid_q[1]) begin
      `INVARIANT(u_engine.u_front.lane_set_q == set1);
      `INVARIANT(u_engine.u_front.code_step_q == step_lo1);
      `INVARIANT(u_engine.u_front.step_hi_q == step_hi1);
    end
  end

  desc_ref_t ref2;
  burst_const_t const2;
  lane_set_e set2;
  logic [Lanes-1:0][CodeFracW-1:0] lane_lo2;
  logic [Lanes-1:0][MulHiW:0] lane_hi2;

  assign ref2   = ref_q[slot_q[2]];
  assign const2 = const_ref_q[slot_q[2]];

  always_comb begin
    set2 = lane_set(ref2, const2.dump_armed, group_q[2]);
    for (int lane = 0; lane < Lanes; lane++) begin
      case (set2)
        LANES_MIX: begin
          lane_lo2[lane] = const2.mix_lo[lane];
          lane_hi2[lane] = {1'b0, const2.mix_hi[lane]} + (MulHiW + 1)'(const2.mix_carry[lane]);
        end
        LANES_NEW: begin
          lane_lo2[lane] = const2.rate_lo[lane];
          lane_hi2[lane] = {1'b0, const2.rate_hi[lane]};
        end
        default: begin
          lane_lo2[lane] = const2.code_lo[lane];
          lane_hi2[lane] = {1'b0, const2.code_hi[lane]};
        end
      endcase
    end
  end

  always_comb begin
    if (rst_n && valid_q[2]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        `INVARIANT(u_engine.u_front.s2_lane_lo_q[lane] == lane_lo2[lane]);
        `INVARIANT(u_engine.u_front.s2_lane_hi_q[lane] == lane_hi2[lane]);
        `INVARIANT(u_engine.u_front.new2[lane] == new_bank(ref2, {1'b0, group_q[2], LaneW'(lane)}));
      end
    end
  end

  // Spacing of every tap: the offset added to the sample's code position
  desc_ref_t ref3;
  burst_const_t const3;
  logic [Lanes-1:0] new3;
  logic [Lanes-1:0][NumOffsets-1:0][CodeFracW:0] tap_sum3;
  logic [Lanes-1:0][NumOffsets-1:0][PosIntW-1:0] tap_hi3;

  assign ref3   = ref_q[slot_q[3]];
  assign const3 = const_ref_q[slot_q[3]];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      new3[lane] = new_bank(ref3, {1'b0, group_q[3], LaneW'(lane)});
      for (int off = 0; off < NumOffsets; off++) begin
        tap_sum3[lane][off] = {1'b0, u_engine.u_front.s3_code_q[lane]}
            + {1'b0, new3[lane] ? const3.sw_tap_lo[off] : const3.tap_lo[off]};
        tap_hi3[lane][off] = new3[lane] ? const3.sw_tap_hi[off] : const3.tap_hi[off];
      end
    end
  end

  always_comb begin
    if (rst_n && valid_q[3]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        `INVARIANT(u_engine.u_front.s3_new_q[lane] == new3[lane]);
      end
    end
  end

`ifdef CHECK_TAPS
  always_comb begin
    if (rst_n && valid_q[3]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int off = 0; off < NumOffsets; off++) begin
          assert (u_engine.u_front.tap_hi3[lane][off] == tap_hi3[lane][off]);
          assert (u_engine.u_front.tap_carry3[lane][off] == tap_sum3[lane][off][CodeFracW]);
          assert (u_engine.u_front.half3[lane][(off < int'(TAP_P)) ? off : off + 1]
                  == tap_sum3[lane][off][CodeFracW-1]);
        end
        assert (u_engine.u_front.half3[lane][TAP_P]
                == u_engine.u_front.s3_code_q[lane][CodeFracW-1]);
      end
    end
  end
`endif

  // Chip, boundary chip and BOC flag of every tap, and the dump side
  desc_ref_t ref4;
  burst_const_t const4;
  logic [Lanes-1:0][NumTaps-1:0] replica4;
  logic [Lanes-1:0] dump_side4;

  assign ref4   = ref_q[slot_q[4]];
  assign const4 = const_ref_q[slot_q[4]];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic sample_new;
      logic [PosIntW-1:0] prompt;
      sample_new = new_bank(ref4, {1'b0, group_q[4], LaneW'(lane)});
      prompt = u_engine.u_front.s4_prompt_q[lane];
      for (int tap = 0; tap < NumTaps; tap++) begin
        logic [PosIntW-1:0] index;
        logic chip;
        if (tap == int'(TAP_P)) begin
          index = prompt;
        end else begin
          index = prompt + u_engine.u_front.s4_tap_hi_q[lane][(tap < int'(TAP_P)) ? tap : tap - 1]
              + PosIntW'(u_engine.u_front.s4_tap_carry_q[lane][(tap < int'(TAP_P)) ? tap : tap - 1]);
        end
        // The window is read through the engine's own vector, which the slot
        // checks tie to this burst's descriptor
        chip = u_engine.u_front.chips4[index];
        if (ref4.switched && !sample_new && (tap < int'(TAP_P)) && (index == ref4.wrap_off)) begin
          chip = ref4.old_next;
        end
        if (ref4.switched && sample_new && (tap > int'(TAP_P))
            && (index == ref4.wrap_off - 1'b1)) begin
          chip = ref4.new_prev;
        end
        replica4[lane][tap] = chip
            ^ ((sample_new ? ref4.sw_boc : ref4.boc) & u_engine.u_front.s4_half_q[lane][tap]);
      end
      dump_side4[lane] = const4.dump_armed && ref4.wrap && (prompt >= ref4.wrap_off);
    end
  end

  always_comb begin
    if (rst_n && valid_q[4]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        `INVARIANT(u_engine.u_front.s4_new_q[lane] == new_bank(
                   ref4, {1'b0, group_q[4], LaneW'(lane)}));
      end
`ifdef CHECK_REPLICA
      assert (u_engine.u_front.replica4 == replica4);
`endif
      `INVARIANT(u_engine.u_front.dump_side4 == dump_side4);
    end
  end

  // Dump split: the first group of a burst with a sample on the dump side
  // dumps, its samples from there on and every later group go to the
  // restarted sums
  logic dumped_q;
  logic dumped5;
  logic dump5;

  assign dumped5 = dumped_q && (group_q[5] != '0);
  assign dump5   = valid_q[5] && !dumped5 && (|u_engine.u_front.s5_dump_side_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dumped_q <= 1'b0;
    end else if (valid_q[5]) begin
      dumped_q <= dumped5 || dump5;
    end
  end

  logic [7:6] dump_q;

  always_ff @(posedge clk) begin
    dump_q <= {dump_q[6], dump5};
  end

  always_comb begin
    if (rst_n) begin
      `INVARIANT(u_engine.u_accum.dumped_q == dumped_q);
      if (valid_q[5]) begin
        `INVARIANT(u_engine.u_accum.dump5 == dump5);
        `INVARIANT(u_engine.u_accum.new_side == (dump5 ? u_engine.u_front.s5_dump_side_q : '0));
      end
      if (valid_q[6]) begin
        `INVARIANT(u_engine.u_accum.s6_dump_q == dump_q[6]);
      end
      if (valid_q[7]) begin
        `INVARIANT(u_engine.u_accum.s7_dump_q == dump_q[7]);
      end
    end
  end

  // Bank, switch mark and code word of the events
  desc_ref_t ref7;
  burst_const_t const7;
  logic latch_new7;

  assign ref7 = ref_q[slot_q[7]];
  assign const7 = const_ref_q[slot_q[7]];
  assign latch_new7 = new_bank(ref7, {1'b0, ref7.latch_off});

  always_comb begin
    if (rst_n && valid_q[7]) begin
      `INVARIANT(u_engine.u_events.dump_evt.chan == ref7.chan);
      `INVARIANT(u_engine.u_events.dump_evt.bank == ref7.bank);
      `INVARIANT(u_engine.u_events.dump_evt.p.dump.sw == ref7.switched);
      `INVARIANT(u_engine.u_events.dump_evt.p.dump.rate == ref7.sw_rate);
      `INVARIANT(u_engine.u_events.latch_evt.chan == ref7.chan);
      `INVARIANT(u_engine.u_events.latch_evt.bank == (latch_new7 ? ref7.sw_bank : ref7.bank));
      `INVARIANT(u_engine.u_events.latch_evt.p.latch.core.code_fw == ((latch_new7 && rate_change(
                 ref7, const7.dump_armed)) ? ref7.sw_code_fw : ref7.code_fw));
    end
  end

endmodule

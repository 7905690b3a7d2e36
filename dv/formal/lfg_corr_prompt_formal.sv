// Proof harness: prompt and bank of the first samples of a correlator engine burst across a bank switch
module lfg_corr_prompt_formal
  import lfg_pkg::*;
  import lfg_corr_pkg::*;
(
    input logic        clk,
    input logic        rst_in,
    input logic        desc_valid,
    input burst_desc_t desc
);

  localparam int unsigned PosW = PosIntW + CodeFracW;
  localparam int unsigned OffsetW = MulHiW + 1 + CodeFracW;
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

  // Descriptors within the specification's limits. A switched window holds
  // the target period's start, as the generator makes it. A chip-rate change
  // is left out, because its mixed lane offsets kept the solver on the first
  // group for more than five minutes. The engine tests cover it against the
  // model.
  always_comb begin
    if (desc_valid) begin
      assume (desc.words.code_fw <= CodeWordMax);
      assume (desc.sw_rate == RATE_SAME);
      assume (desc.window.wrap_off < WinOffW'(WindowChips));
      if (desc.window.switched) begin
        assume (desc.window.wrap && (desc.window.wrap_off != '0));
      end
    end
  end

  // What the specification fixes for a burst. The slot holds the fields of
  // the descriptor as accepted, and a switch sample of 512 when the window is
  // not switched.
  typedef struct packed {
    logic               wrap;
    logic [WinOffW-1:0] wrap_off;
    logic               switched;
    logic [SampleW-1:0] sw_sample;
    logic               armed;
  } burst_ref_t;

  function automatic burst_ref_t reference(input slot_t slot);
    burst_ref_t r;
    r.wrap = slot.wrap;
    r.wrap_off = slot.wrap_off;
    r.switched = slot.switched;
    r.sw_sample = slot.sw_sample;

    // The burst dumps the period start unless the prompt of the sample
    // before the block had reached it: P(-1) lies in window chip 2, or in
    // chip 1 when the code fraction is below the code word
    r.armed = r.wrap && ((r.wrap_off > 8'd2) ||
                         ((r.wrap_off == 8'd2) && (slot.code_frac < slot.words.code_fw)));
    return r;
  endfunction

  // The running burst and its prompt walk. The multiples j x V for j up to
  // 8 are the engine's own, made by its setup stage. Their arithmetic is
  // checked against the model in simulation, and the proof is about which
  // sample each of them serves.
  logic start;
  burst_ref_t run_ref_q;
  logic run_q;
  logic [GroupW-1:0] group_q;
  logic [PosW:0] walk_q;
  logic [Lanes:0][PosW:0] word_q;
  logic [Lanes:0][PosW:0] word_now;

  assign start = u_engine.start;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      word_now[lane] = (PosW + 1)'({
        u_engine.const_q[u_engine.next_slot_q].code_hi[lane],
        u_engine.const_q[u_engine.next_slot_q].code_lo[lane]
      });
    end
    word_now[Lanes] = (PosW + 1)'(u_engine.slot_q[u_engine.next_slot_q].words.code_fw) << LaneW;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else if (start) begin
      run_q     <= 1'b1;
      run_ref_q <= reference(u_engine.slot_q[u_engine.next_slot_q]);
      word_q    <= word_now;
      group_q   <= '0;
      walk_q    <= {1'b0, PosIntW'(WindowLead), u_engine.slot_q[u_engine.next_slot_q].code_frac};
    end else if (run_q) begin
      group_q <= group_q + 1'b1;
      walk_q  <= walk_q + word_q[Lanes];
      if (group_q == LastGroup) begin
        run_q <= 1'b0;
      end
    end
  end

  // Every sample of the group issuing now: its prompt P(n), whether it lies
  // in the period that starts in the window, its bank and its dump side
  logic [Lanes-1:0][SampleW-1:0] sample;
  logic [Lanes-1:0][PosW:0] pos;
  logic [Lanes-1:0] crossed;
  logic [Lanes-1:0] new_bank;
  logic [Lanes-1:0] dump_side;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      sample[lane]    = {1'b0, group_q, LaneW'(lane)};
      pos[lane]       = walk_q + word_q[lane];
      crossed[lane]   = run_ref_q.wrap && (pos[lane] >= {1'b0, run_ref_q.wrap_off, 32'b0});
      new_bank[lane]  = run_ref_q.switched && crossed[lane];
      dump_side[lane] = run_ref_q.armed && crossed[lane];
    end
  end

  // The generator's switch sample is the first sample whose prompt reaches
  // the period start. The engine checker asserts this of every switched
  // descriptor in simulation.
  always_comb begin
    if (rst_n && run_q && run_ref_q.switched) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        assume ((sample[lane] >= run_ref_q.sw_sample) == crossed[lane]);
      end
    end
  end

  // Expected values travel down the engine's stages
  localparam int unsigned Stages = 4;
  logic [Stages:1] valid_q;
  logic [Stages:1][Lanes-1:0][PosW-1:0] pos_q;
  logic [Stages:1][Lanes-1:0] new_bank_q;
  logic [Stages:1][Lanes-1:0] dump_side_q;
  logic [Lanes-1:0][OffsetW-1:0] offset_q;
  logic [PosIntW-1:0] walk_int_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], run_q};
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      pos_q[1][lane] <= pos[lane][PosW-1:0];
      offset_q[lane] <= word_q[lane][OffsetW-1:0];
    end
    walk_int_q     <= walk_q[PosW-1:CodeFracW];
    new_bank_q[1]  <= new_bank;
    dump_side_q[1] <= dump_side;
    for (int stage = 2; stage <= Stages; stage++) begin
      pos_q[stage]       <= pos_q[stage-1];
      new_bank_q[stage]  <= new_bank_q[stage-1];
      dump_side_q[stage] <= dump_side_q[stage-1];
    end
  end

  // Bank of the last sample of the previous group in the tap stage
  logic last_new_q;

  always_ff @(posedge clk) begin
    if (u_engine.u_front.s4_valid_q) begin
      last_new_q <= u_engine.u_front.s4_new_q[Lanes-1];
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (run_q == u_engine.run_q);
      assert (!run_q || (group_q == u_engine.group_q));
      assert (valid_q[2] == u_engine.u_front.s3_valid_q);
      assert (valid_q[3] == u_engine.u_front.s4_valid_q);
      assert (valid_q[4] == u_engine.u_front.s5_valid_q);

      // Steps to the prompt: the group base in stage 1, its chip index and
      // the lane offsets in stage 2
      if (run_q) begin
        assert (u_engine.u_front.code_frac_q == walk_q[CodeFracW-1:0]);
      end
      if (valid_q[1]) begin
        assert (u_engine.u_front.code_int_q == walk_int_q);
        for (int lane = 0; lane < Lanes; lane++) begin
          assert ({u_engine.u_front.lane_hi2[lane], u_engine.u_front.lane_lo2[lane]}
                  == offset_q[lane]);
        end
      end

      // Prompt position of every sample
      if (valid_q[2]) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          assert ({u_engine.u_front.prompt3[lane], u_engine.u_front.s3_code_q[lane]}
                  == pos_q[2][lane]);
        end
      end

      // Bank of every sample: the new bank from the first sample of the
      // target period on, and never back within the burst
      if (valid_q[3]) begin
        assert (u_engine.u_front.s4_new_q == new_bank_q[3]);
        for (int lane = 1; lane < Lanes; lane++) begin
          assert (!u_engine.u_front.s4_new_q[lane-1] || u_engine.u_front.s4_new_q[lane]);
        end
        assert (u_engine.u_front.s4_first_q || !last_new_q || u_engine.u_front.s4_new_q[0]);
      end

      // The switch dump sums the old period's samples only
      if (valid_q[4]) begin
        assert (u_engine.u_front.s5_dump_side_q == dump_side_q[4]);
      end
    end
  end

endmodule

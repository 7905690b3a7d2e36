// Chip window generator of one engine
//
// A request brings the code state at the window base. We read the channel's
// bank entry and run 20 groups of eight chips of an LFSR code, or shift three
// code RAM words of a memory code, and apply the secondary code last. A window
// that crosses into a commit's target period takes a pass in each bank.
module lfg_code_gen_window
  import lfg_pkg::*;
  import lfg_code_gen_pkg::*;
#(
    // The acquisition fill wants the bare primary code and never switches
    parameter bit Secondary = 1'b1,
    parameter bit Switch = 1'b1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           lfg_chip_if.generator                    chip,
    output logic                                    cfg_rd_req,
    output logic                 [    CfgAddrW-1:0] cfg_rd_addr,
    input  logic                                    cfg_rd_gnt,
    input  code_cfg_t                               cfg_rd_data,
    output logic                                    code_rd_req,
    output logic                 [CodeRamAddrW-1:0] code_rd_addr,
    input  logic                                    code_rd_gnt,
    input  logic                 [    CodeRamW-1:0] code_rd_data
);

  typedef enum logic [3:0] {
    GEN_IDLE,
    GEN_CFG_REQ,
    GEN_CFG_DATA,
    GEN_POWERS,
    GEN_GROUPS,
    GEN_MEM_READ,
    GEN_MEM_SHIFT,
    GEN_RESPOND,
    GEN_ADVANCE,
    GEN_PASS_END,
    GEN_PASS_START,
    GEN_TAIL_WAIT
  } gen_state_e;

  localparam int unsigned MemWordsPerWindow = 3;
  localparam int unsigned MemIdxW = 2;
  localparam int unsigned SecExtW = 1 << SecIdxW;
  localparam int unsigned WinOffMax = WindowChips;

  typedef logic [GroupChips-1:0][LfsrW-1:0] group_states_t;

  gen_state_e                     state_q;
  logic                           up_q;
  chip_req_t                      req_q;
  // The Galois bits are used as a pass starts, not from here
  /* verilator lint_off UNUSEDSIGNAL */
  code_cfg_t                      cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Bank switch
  logic                           sw_hit_q;
  logic                           switched_q;
  logic                           pass_b_q;
  logic                           capture_en_q;
  logic        [     WinOffW-1:0] stop_q;
  logic        [     WinOffW-1:0] adv_q;
  logic        [   GroupIdxW-1:0] last_group_q;
  code_cfg_t                      cfg_new_q;
  logic                           cfg_new_pend_q;
  logic                           cfg_new_gnt_q;
  logic                           cfg_new_valid_q;
  logic        [ WindowChips-1:0] old_chips_q;
  logic                           old_next_q;
  logic                           sec_new;
  logic                           sec_prev;
  logic                           tail_mem_q;
  logic                           tail_done_q;
  logic                           adv_done_q;
  logic        [SampleInBlockW:0] sw_sample_q;
  logic        [   CodeSpanW-1:0] to_wrap_now;
  logic                           switch_now;
  logic                           defer_now;
  logic                           pass_start;
  code_cfg_t                      pass_cfg;
  // The pass start needs no period or secondary index
  /* verilator lint_off UNUSEDSIGNAL */
  code_state_t                    pass_base;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     SecIdxW-1:0] sec_prev_idx;
  logic                           adv_start;
  logic                           adv_done;
  logic                           adv_found;
  logic        [SampleInBlockW:0] adv_sample;
  logic        [     WinOffW-1:0] adv_value;
  logic                           tail_start;
  logic                           tail_done;
  logic                           tail_chip;
  logic        [ ChipInWordW-1:0] tail_pos;
  logic        [CodeRamAddrW-1:0] tail_addr;

  // Derived once per request
  logic        [   CodeSpanW-1:0] to_wrap;
  logic        [     WinOffW-1:0] wrap_clamp;
  logic        [ WindowChips-1:0] before_wrap;
  logic        [ WindowChips-1:0] before_wrap_q;
  logic                           mask_update;
  logic                           sec_bit0_q;
  logic                           sec_bit1_q;
  logic                           wrap_q;
  logic        [     WinOffW-1:0] wrap_off_q;
  logic        [   CodeSpanW-1:0] next_sum;
  logic        [       ChipW-1:0] next_chip_q;
  logic        [     PeriodW-1:0] next_period_q;
  logic        [     SecIdxW-1:0] next_sec_q;
  logic        [     SecIdxW-1:0] sec_after;
  logic        [     SecExtW-1:0] sec_ext;

  // Powers of both registers
  logic                           powers_start;
  logic                           powers_busy_a;
  logic                           powers_busy_b;
  logic                           powers_last;
  logic        [   GroupPosW-1:0] power_a;
  logic        [   GroupPosW-1:0] power_b;
  lfsr_matrix_t even_cols_a, odd_cols_a, jump_a;
  lfsr_matrix_t even_cols_b, odd_cols_b, jump_b;
  logic [LfsrW-1:0] even_seed_a, odd_seed_a;
  logic [LfsrW-1:0] even_seed_b, odd_seed_b;
  group_states_t rows_a_q, rows_b_q;
  group_states_t seed_states_a_q, seed_states_b_q;
  logic [GroupChips-1:0] seed_outs_a_q, seed_outs_b_q;
  lfsr_matrix_t partial_a_q, partial_b_q;

  // Group loop
  logic         [   GroupIdxW-1:0] group_q;
  logic         [       ChipW-1:0] count_a_q;
  logic         [       ChipW-1:0] count_b_q;
  logic         [       LfsrW-1:0] lfsr_a_q;
  logic         [       LfsrW-1:0] lfsr_b_q;
  logic         [   CodeSpanW-1:0] to_period_end_q;
  logic         [   CodeSpanW-1:0] len_less_group_q;
  logic         [       ChipW-1:0] to_reset_a_q;
  logic         [       ChipW-1:0] to_reset_b_q;
  logic         [       ChipW-1:0] to_reset_a_next;
  logic         [       ChipW-1:0] to_reset_b_next;
  logic         [       ChipW-1:0] reset_less_group_a_q;
  logic         [       ChipW-1:0] reset_less_group_b_q;
  logic                            period_ends;
  logic         [   GroupPosW-1:0] period_end_pos;
  logic         [  GroupChips-1:0] chips_a;
  logic         [  GroupChips-1:0] chips_b;
  logic         [  GroupChips-1:0] group_chips;
  logic         [       LfsrW-1:0] lfsr_a_next;
  logic         [       LfsrW-1:0] lfsr_b_next;
  logic         [       ChipW-1:0] count_a_next;
  logic         [       ChipW-1:0] count_b_next;
  logic         [       LfsrW-1:0] lfsr_a_at_advance;
  logic         [       LfsrW-1:0] lfsr_b_at_advance;
  logic         [       ChipW-1:0] count_a_at_advance;
  logic         [       ChipW-1:0] count_b_at_advance;
  logic                            capture_next;
  logic         [       LfsrW-1:0] next_lfsr_a_q;
  logic         [       LfsrW-1:0] next_lfsr_b_q;
  logic         [       ChipW-1:0] next_count_a_q;
  logic         [       ChipW-1:0] next_count_b_q;
  logic         [ WindowChips-1:0] window_q;

  // Memory code words
  logic         [     MemIdxW-1:0] mem_issued_q;
  logic         [     MemIdxW-1:0] mem_received_q;
  logic                            code_gnt_q;
  logic         [    CodeRamW-1:0] mem_word0_q;
  logic         [    CodeRamW-1:0] mem_word1_q;
  logic         [ WindowChips-1:0] mem_head_q;
  logic         [CodeRamAddrW-1:0] mem_first_addr;
  logic         [ WindowChips-1:0] mem_tail;
  logic         [ WindowChips-1:0] mem_wrapped;

  logic         [ WindowChips-1:0] old_chips;

  logic                            old_at_wrap;
  logic         [ WindowChips-1:0] new_chips;
  chip_window_t                    rsp_q;
  logic                            rsp_valid_q;

  // Reload positions of one register in the current group, from the chips left
  // to its reload and to the period end. A reset length of at least eight chips
  // allows one reload from the count, and it is void if the period ends first,
  // since the period start restarts the count.
  function automatic logic [GroupChips-1:0] reload_flags(input logic [ChipW-1:0] to_reset,
                                                         input logic period_end,
                                                         input logic [GroupPosW-1:0] period_pos);
    logic [GroupChips-1:0] flags;
    flags = '0;
    if (period_end) begin
      flags[period_pos] = 1'b1;
    end
    if ((to_reset < ChipW'(GroupChips)) && !(period_end && (ChipW'(period_pos) < to_reset))) begin
      flags[to_reset[GroupPosW-1:0]] = 1'b1;
    end
    return flags;
  endfunction

  // Chips left to a register's next reload once the group has run
  function automatic logic [ChipW-1:0] next_to_reset(input logic [ChipW-1:0] to_reset,
                                                     input logic [ChipW-1:0] reset_less_group,
                                                     input logic [GroupChips-1:0] reloads);
    logic seen;
    logic [GroupPosW-1:0] last;
    seen = 1'b0;
    last = '0;
    for (int position = 0; position < GroupChips; position++) begin
      if (reloads[position]) begin
        seen = 1'b1;
        last = GroupPosW'(position);
      end
    end
    return seen ? reset_less_group + ChipW'(last) : to_reset - ChipW'(GroupChips);
  endfunction

  // Chips, end state and the state at chip `stop` of one register's group
  task automatic run_group(input logic [LfsrW-1:0] start_state, input logic [ChipW-1:0] count,
                           input logic [GroupChips-1:0] reloads, input group_states_t rows,
                           input group_states_t seed_states, input logic [GroupChips-1:0] seed_outs,
                           input lfsr_matrix_t jump, input lfsr_matrix_t partial,
                           input logic [GroupPosW-1:0] stop, output logic [GroupChips-1:0] chips,
                           output logic [LfsrW-1:0] end_state, output logic [ChipW-1:0] end_count,
                           output logic [LfsrW-1:0] stop_state,
                           output logic [ChipW-1:0] stop_count);
    logic seen;
    logic [GroupPosW-1:0] last;
    logic [GroupPosW-1:0] since;
    seen = 1'b0;
    last = '0;
    stop_state = matrix_apply(partial, start_state);
    stop_count = count + ChipW'(stop);
    for (int position = 0; position < GroupChips; position++) begin
      since = GroupPosW'(position) - last - 1'b1;
      if (seen) begin
        chips[position] = seed_outs[since];
      end else begin
        chips[position] = ^(rows[position] & start_state);
      end
      if (seen && (GroupPosW'(position) == stop)) begin
        stop_state = seed_states[since];
        stop_count = ChipW'(since);
      end
      if (reloads[position]) begin
        seen = 1'b1;
        last = GroupPosW'(position);
      end
    end
    since = GroupPosW'(GroupChips - 1) - last;
    if (seen) begin
      end_state = seed_states[since];
      end_count = ChipW'(since);
    end else begin
      end_state = matrix_apply(jump, start_state);
      end_count = count + ChipW'(GroupChips);
    end
  endtask

  // After the old pass of a switched window the new pass follows, and the
  // response waits for the new code's last chip
  function automatic gen_state_e pass_end_state();
    if (switched_q && !pass_b_q) begin
      return GEN_PASS_END;
    end
    if (switched_q && !(tail_done_q && adv_done_q)) begin
      return GEN_TAIL_WAIT;
    end
    return GEN_RESPOND;
  endfunction

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= GEN_IDLE;
      up_q        <= 1'b0;
      code_gnt_q  <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      up_q        <= 1'b1;
      code_gnt_q  <= code_rd_req && code_rd_gnt;
      rsp_valid_q <= 1'b0;
      case (state_q)
        GEN_IDLE: begin
          if (chip.req_valid && chip.req_ready) begin
            state_q <= cfg_rd_gnt ? GEN_CFG_DATA : GEN_CFG_REQ;
          end
        end
        GEN_CFG_REQ: begin
          if (cfg_rd_gnt) begin
            state_q <= GEN_CFG_DATA;
          end
        end
        GEN_CFG_DATA: begin
          if (defer_now) begin
            state_q <= GEN_ADVANCE;
          end else begin
            state_q <= cfg_rd_data.memory ? GEN_MEM_READ : GEN_POWERS;
          end
        end
        GEN_ADVANCE: begin
          if (adv_done) begin
            state_q <= GEN_PASS_START;
          end
        end
        GEN_PASS_START: begin
          if (!pass_b_q || cfg_new_valid_q) begin
            state_q <= pass_cfg.memory ? GEN_MEM_READ : GEN_POWERS;
          end
        end
        GEN_PASS_END: begin
          state_q <= GEN_PASS_START;
        end
        GEN_TAIL_WAIT: begin
          if (tail_done_q && adv_done_q) begin
            state_q <= GEN_RESPOND;
          end
        end
        GEN_POWERS: begin
          if (powers_last) begin
            state_q <= GEN_GROUPS;
          end
        end
        GEN_GROUPS: begin
          if (group_q == last_group_q) begin
            state_q <= pass_end_state();
          end
        end
        GEN_MEM_READ: begin
          if (code_gnt_q && (mem_received_q == MemIdxW'(MemWordsPerWindow - 1))) begin
            state_q <= GEN_MEM_SHIFT;
          end
        end
        GEN_MEM_SHIFT: begin
          state_q <= pass_end_state();
        end
        default: begin
          state_q     <= GEN_IDLE;
          rsp_valid_q <= 1'b1;
        end
      endcase
    end
  end

  assign chip.req_ready = rst_n && up_q && (state_q == GEN_IDLE);
  assign chip.rsp_valid = rsp_valid_q;
  assign chip.rsp       = rsp_q;

  // Request and configuration
  always_ff @(posedge clk) begin
    if (chip.req_valid && chip.req_ready) begin
      req_q <= chip.req;
      sw_hit_q <= Switch && chip.req.sw.valid &&
          (chip.req.base.period + 1'b1 == chip.req.sw.period);
    end
    if ((state_q == GEN_CFG_DATA) || pass_start) begin
      cfg_q <= pass_cfg;
    end
  end

  // The window switches when the target period starts inside it. The first
  // pass runs the old bank up to the chip after the switch offset W, the
  // second runs the new bank from chip 0 of the target period, and the two
  // are merged at W. A chip-rate change first waits for the advance.
  assign to_wrap_now = CodeSpanW'(cfg_rd_data.code_len) - CodeSpanW'(req_q.base.chip);
  assign switch_now = sw_hit_q && (to_wrap_now != '0) && (to_wrap_now < CodeSpanW'(WinOffMax));
  assign defer_now = switch_now && (req_q.sw_rate != RATE_SAME);
  assign adv_start = (state_q == GEN_CFG_DATA) && switch_now;

  assign pass_start = ((state_q == GEN_CFG_DATA) && !defer_now) ||
      ((state_q == GEN_PASS_START) && (!pass_b_q || cfg_new_valid_q));
  assign pass_cfg = (state_q == GEN_CFG_DATA) ? cfg_rd_data : pass_b_q ? cfg_new_q : cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_b_q   <= 1'b0;
      switched_q <= 1'b0;
    end else if (state_q == GEN_CFG_DATA) begin
      pass_b_q   <= 1'b0;
      switched_q <= switch_now;
    end else if (state_q == GEN_PASS_END) begin
      pass_b_q <= 1'b1;
    end
  end

  // Advance and capture point of each pass
  always_ff @(posedge clk) begin
    if (state_q == GEN_CFG_DATA) begin
      adv_q <= req_q.advance;
      stop_q <= req_q.advance;
      capture_en_q <= 1'b1;
      last_group_q <= switch_now ? GroupIdxW'(to_wrap_now >> GroupPosW) :
          GroupIdxW'(WindowGroups - 1);
    end else if ((state_q == GEN_ADVANCE) && adv_done) begin
      if (adv_found) begin
        adv_q  <= adv_value;
        stop_q <= adv_value;
      end
    end else if (state_q == GEN_PASS_END) begin
      stop_q <= adv_q - wrap_off_q;
      capture_en_q <= (adv_q >= wrap_off_q);
      last_group_q <= GroupIdxW'((WinOffW'(WindowChips - 1) - wrap_off_q) >> GroupPosW);
    end
  end

  if (Switch) begin : g_switch
    lfg_code_gen_advance u_advance (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (adv_start),
        .code_frac (req_q.code_frac),
        .code_fw   (req_q.code_fw),
        .sw_code_fw(req_q.sw_code_fw),
        .wrap_off  (WinOffW'(to_wrap_now)),
        .done      (adv_done),
        .found     (adv_found),
        .sample    (adv_sample),
        .advance   (adv_value)
    );

    lfg_code_gen_tail u_tail (
        .clk  (clk),
        .rst_n(rst_n),
        .start(tail_start),
        .cfg  (cfg_rd_data),
        .done (tail_done),
        .chip (tail_chip)
    );
  end else begin : g_no_switch
    assign adv_done   = 1'b0;
    assign adv_found  = 1'b0;
    assign adv_sample = '0;
    assign adv_value  = '0;
    assign tail_done  = 1'b0;
    assign tail_chip  = 1'b0;
    logic unused_switch;
    assign unused_switch = ^{req_q.sw_code_fw, req_q.code_frac, req_q.code_fw, tail_start, adv_start};
  end

  // The switch sample is found for every switched window, since the engine
  // picks each sample's bank by it
  always_ff @(posedge clk) begin
    if (state_q == GEN_CFG_DATA) begin
      sw_sample_q <= (SampleInBlockW + 1)'(SamplesPerBlock);
      adv_done_q  <= 1'b0;
    end else if (adv_done) begin
      sw_sample_q <= adv_sample;
      adv_done_q  <= 1'b1;
    end
  end

  // New bank entry, read while the old pass runs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_new_pend_q  <= 1'b0;
      cfg_new_gnt_q   <= 1'b0;
      cfg_new_valid_q <= 1'b0;
    end else begin
      cfg_new_gnt_q <= cfg_new_pend_q && cfg_rd_gnt;
      if (state_q == GEN_CFG_DATA) begin
        cfg_new_pend_q  <= switch_now;
        cfg_new_valid_q <= 1'b0;
      end else if (cfg_new_pend_q && cfg_rd_gnt) begin
        cfg_new_pend_q <= 1'b0;
      end
      if (cfg_new_gnt_q) begin
        cfg_new_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_new_gnt_q) begin
      cfg_new_q <= cfg_rd_data;
    end
  end

  // The new code's last chip, for the late taps just before W: a short matrix
  // power loop for an LFSR code, a bit of a third RAM word otherwise
  assign tail_start = cfg_new_gnt_q && !cfg_rd_data.memory;

  always_ff @(posedge clk) begin
    if (state_q == GEN_CFG_DATA) begin
      tail_done_q <= 1'b0;
    end else if (cfg_new_gnt_q && cfg_rd_data.memory) begin
      tail_done_q <= 1'b1;
    end else if (tail_done) begin
      tail_done_q <= 1'b1;
    end
  end

  // The first read is asked for in the acceptance cycle
  assign cfg_rd_req = (state_q == GEN_CFG_REQ) || (chip.req_valid && chip.req_ready) ||
      cfg_new_pend_q;
  assign cfg_rd_addr = cfg_new_pend_q ? {req_q.chan[ChanIdxW-1:0], req_q.sw.bank} :
      (state_q == GEN_CFG_REQ) ? {req_q.chan[ChanIdxW-1:0], req_q.bank} :
      {chip.req.chan[ChanIdxW-1:0], chip.req.bank};
  assign powers_last = powers_busy_a && (power_a == GroupPosW'(GroupChips - PowerSteps));
  assign powers_start = pass_start && !pass_cfg.memory;

  // Start state of a pass: the window base, or chip 0 of the target period
  always_comb begin
    pass_base = req_q.base;
    if (pass_b_q) begin
      pass_base.chip    = '0;
      pass_base.lfsr_a  = cfg_q.lfsr_a.seed;
      pass_base.lfsr_b  = cfg_q.lfsr_b.seed;
      pass_base.count_a = '0;
      pass_base.count_b = '0;
    end
  end

  // Period boundary and next base
  always_comb begin
    sec_ext    = SecExtW'(cfg_q.sec_code);
    sec_after  = (req_q.base.sec + 1'b1 == cfg_q.sec_len) ? '0 : req_q.base.sec + 1'b1;
    to_wrap    = CodeSpanW'(cfg_q.code_len) - CodeSpanW'(req_q.base.chip);
    wrap_clamp = (to_wrap < CodeSpanW'(WinOffMax)) ? WinOffW'(to_wrap) : WinOffW'(WinOffMax);
    next_sum   = CodeSpanW'(req_q.base.chip) + CodeSpanW'(adv_q);
  end

  // The wrap mask comes from the clamp registered a cycle before, which keeps
  // the 132 compares off the subtract. It is right by the end of the state
  // because both states last at least two cycles on the same request and
  // configuration, and it is read only after them.
  always_comb begin
    for (int offset = 0; offset < WindowChips; offset++) begin
      before_wrap[offset] = (WinOffW'(offset) < wrap_off_q);
    end
  end

  assign mask_update = ((state_q == GEN_POWERS) || (state_q == GEN_MEM_READ)) && !pass_b_q;

  always_ff @(posedge clk) begin
    if (mask_update) begin
      before_wrap_q <= before_wrap;
      sec_bit0_q    <= Secondary && sec_ext[req_q.base.sec];
      sec_bit1_q    <= Secondary && sec_ext[sec_after];
      wrap_q        <= (to_wrap != '0) && (to_wrap < CodeSpanW'(WinOffMax));
      wrap_off_q    <= wrap_clamp;
      if (next_sum >= CodeSpanW'(cfg_q.code_len)) begin
        next_chip_q   <= ChipW'(next_sum - CodeSpanW'(cfg_q.code_len));
        next_period_q <= req_q.base.period + 1'b1;
        next_sec_q    <= sec_after;
      end else begin
        next_chip_q   <= ChipW'(next_sum);
        next_period_q <= req_q.base.period;
        next_sec_q    <= req_q.base.sec;
      end
    end
  end

  // Register powers. The eight-chip matrix, the output rows and the seed's
  // first eight states take four cycles, and each chip of a group is then one
  // parity of the group's start state.
  lfg_code_gen_powers u_powers_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (powers_start),
      .feedback (pass_cfg.lfsr_a.feedback),
      .galois   (pass_cfg.galois_a),
      .seed     (pass_cfg.lfsr_a.seed),
      .busy     (powers_busy_a),
      .power    (power_a),
      .even_cols(even_cols_a),
      .even_seed(even_seed_a),
      .odd_cols (odd_cols_a),
      .odd_seed (odd_seed_a),
      .jump     (jump_a)
  );

  lfg_code_gen_powers u_powers_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (powers_start),
      .feedback (pass_cfg.lfsr_b.feedback),
      .galois   (pass_cfg.galois_b),
      .seed     (pass_cfg.lfsr_b.seed),
      .busy     (powers_busy_b),
      .power    (power_b),
      .even_cols(even_cols_b),
      .even_seed(even_seed_b),
      .odd_cols (odd_cols_b),
      .odd_seed (odd_seed_b),
      .jump     (jump_b)
  );

  // Output rows and seed states as the powers pass
  always_ff @(posedge clk) begin
    if (powers_busy_a) begin
      for (int column = 0; column < LfsrW; column++) begin
        rows_a_q[power_a][column]   <= ^(even_cols_a[column] & cfg_q.lfsr_a.out_mask);
        rows_a_q[power_a+1][column] <= ^(odd_cols_a[column] & cfg_q.lfsr_a.out_mask);
      end
      seed_states_a_q[power_a] <= even_seed_a;
      seed_states_a_q[power_a+1] <= odd_seed_a;
      seed_outs_a_q[power_a] <= ^(even_seed_a & cfg_q.lfsr_a.out_mask);
      seed_outs_a_q[power_a+1] <= ^(odd_seed_a & cfg_q.lfsr_a.out_mask);
      if (stop_q[GroupPosW-1:0] == power_a) begin
        partial_a_q <= even_cols_a;
      end
      if (stop_q[GroupPosW-1:0] == power_a + 1'b1) begin
        partial_a_q <= odd_cols_a;
      end
    end
    if (powers_busy_b) begin
      for (int column = 0; column < LfsrW; column++) begin
        rows_b_q[power_b][column]   <= ^(even_cols_b[column] & cfg_q.lfsr_b.out_mask);
        rows_b_q[power_b+1][column] <= ^(odd_cols_b[column] & cfg_q.lfsr_b.out_mask);
      end
      seed_states_b_q[power_b] <= even_seed_b;
      seed_states_b_q[power_b+1] <= odd_seed_b;
      seed_outs_b_q[power_b] <= ^(even_seed_b & cfg_q.lfsr_b.out_mask);
      seed_outs_b_q[power_b+1] <= ^(odd_seed_b & cfg_q.lfsr_b.out_mask);
      if (stop_q[GroupPosW-1:0] == power_b) begin
        partial_b_q <= even_cols_b;
      end
      if (stop_q[GroupPosW-1:0] == power_b + 1'b1) begin
        partial_b_q <= odd_cols_b;
      end
    end
  end

  // One group of eight chips
  always_comb begin
    logic [GroupChips-1:0] reloads_a;
    logic [GroupChips-1:0] reloads_b;
    period_ends     = (to_period_end_q < CodeSpanW'(GroupChips));
    period_end_pos  = to_period_end_q[GroupPosW-1:0];
    reloads_a       = reload_flags(to_reset_a_q, period_ends, period_end_pos);
    reloads_b       = reload_flags(to_reset_b_q, period_ends, period_end_pos);
    to_reset_a_next = next_to_reset(to_reset_a_q, reset_less_group_a_q, reloads_a);
    to_reset_b_next = next_to_reset(to_reset_b_q, reset_less_group_b_q, reloads_b);
    run_group(lfsr_a_q, count_a_q, reloads_a, rows_a_q, seed_states_a_q, seed_outs_a_q, jump_a,
              partial_a_q, stop_q[GroupPosW-1:0], chips_a, lfsr_a_next, count_a_next,
              lfsr_a_at_advance, count_a_at_advance);
    run_group(lfsr_b_q, count_b_q, reloads_b, rows_b_q, seed_states_b_q, seed_outs_b_q, jump_b,
              partial_b_q, stop_q[GroupPosW-1:0], chips_b, lfsr_b_next, count_b_next,
              lfsr_b_at_advance, count_b_at_advance);
    group_chips = chips_a ^ (cfg_q.combine ? chips_b : '0);
    capture_next = (state_q == GEN_GROUPS) && capture_en_q &&
        (WinOffW'(group_q) == (stop_q >> GroupPosW));
  end

  always_ff @(posedge clk) begin
    if (state_q == GEN_POWERS) begin
      group_q              <= '0;
      count_a_q            <= pass_base.count_a;
      count_b_q            <= pass_base.count_b;
      lfsr_a_q             <= pass_base.lfsr_a;
      lfsr_b_q             <= pass_base.lfsr_b;
      to_period_end_q      <= CodeSpanW'(cfg_q.code_len) - CodeSpanW'(pass_base.chip) - 1'b1;
      len_less_group_q     <= CodeSpanW'(cfg_q.code_len) - CodeSpanW'(GroupChips);
      to_reset_a_q         <= cfg_q.lfsr_a.reset_len - pass_base.count_a - 1'b1;
      to_reset_b_q         <= cfg_q.lfsr_b.reset_len - pass_base.count_b - 1'b1;
      reset_less_group_a_q <= cfg_q.lfsr_a.reset_len - ChipW'(GroupChips);
      reset_less_group_b_q <= cfg_q.lfsr_b.reset_len - ChipW'(GroupChips);
    end else if (state_q == GEN_GROUPS) begin
      to_period_end_q <= period_ends ? len_less_group_q + CodeSpanW'(period_end_pos) :
          to_period_end_q - CodeSpanW'(GroupChips);
      to_reset_a_q <= to_reset_a_next;
      to_reset_b_q <= to_reset_b_next;
      group_q <= group_q + 1'b1;
      count_a_q <= count_a_next;
      count_b_q <= count_b_next;
      lfsr_a_q <= lfsr_a_next;
      lfsr_b_q <= lfsr_b_next;
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == GEN_MEM_READ) && capture_en_q) begin
      next_lfsr_a_q  <= '0;
      next_lfsr_b_q  <= '0;
      next_count_a_q <= '0;
      next_count_b_q <= '0;
    end else if (capture_next) begin
      next_lfsr_a_q  <= lfsr_a_at_advance;
      next_lfsr_b_q  <= lfsr_b_at_advance;
      next_count_a_q <= count_a_at_advance;
      next_count_b_q <= count_b_at_advance;
    end
  end

  // Memory code words: the base chip's word, the one after it and the code's first
  assign mem_first_addr = cfg_q.mem_base + CodeRamAddrW'(pass_base.chip >> ChipInWordW);
  assign tail_pos = ChipInWordW'(cfg_q.code_len - 1'b1);
  assign tail_addr = cfg_q.mem_base + CodeRamAddrW'((cfg_q.code_len - 1'b1) >> ChipInWordW);
  assign code_rd_req = (state_q == GEN_MEM_READ) && (mem_issued_q != MemIdxW'(MemWordsPerWindow));

  always_comb begin
    case (mem_issued_q)
      MemIdxW'(0): code_rd_addr = mem_first_addr;
      MemIdxW'(1): code_rd_addr = mem_first_addr + 1'b1;
      default:     code_rd_addr = pass_b_q ? tail_addr : cfg_q.mem_base;
    endcase
  end

  always_ff @(posedge clk) begin
    if (state_q != GEN_MEM_READ) begin
      mem_issued_q   <= '0;
      mem_received_q <= '0;
    end else begin
      if (code_rd_req && code_rd_gnt) begin
        mem_issued_q <= mem_issued_q + 1'b1;
      end
      if (code_gnt_q) begin
        mem_received_q <= mem_received_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == GEN_MEM_READ) && code_gnt_q) begin
      case (mem_received_q)
        MemIdxW'(0): mem_word0_q <= code_rd_data;
        MemIdxW'(1): mem_word1_q <= code_rd_data;
        default: begin
          if (pass_b_q) begin
            tail_mem_q <= code_rd_data[tail_pos];
          end else begin
            mem_head_q <= code_rd_data[WindowChips-1:0];
          end
        end
      endcase
    end
  end

  assign mem_tail    = WindowChips'({mem_word1_q, mem_word0_q} >> pass_base.chip[ChipInWordW-1:0]);
  assign mem_wrapped = mem_head_q << wrap_off_q;

  // Window
  always_ff @(posedge clk) begin
    if (state_q == GEN_GROUPS) begin
      window_q[GroupChips*group_q+:GroupChips] <= group_chips;
    end else if ((state_q == GEN_MEM_SHIFT) && pass_b_q) begin
      window_q <= mem_tail;
    end else if (state_q == GEN_MEM_SHIFT) begin
      window_q <= (mem_tail & before_wrap_q) | (mem_wrapped & ~before_wrap_q);
    end
  end

  // Old chips with their secondary bits, kept while the new pass runs. The
  // chip at W is the old code's continuation.
  assign sec_prev_idx = (req_q.sw.sec == '0) ? cfg_q.sec_len - 1'b1 : req_q.sw.sec - 1'b1;

  always_ff @(posedge clk) begin
    if (state_q == GEN_PASS_END) begin
      old_chips_q <= old_chips;
      old_next_q  <= old_at_wrap;
    end
  end

  // Response. The configuration is the new bank's once the new pass has run.
  assign sec_new = Secondary && sec_ext[req_q.sw.sec];
  assign sec_prev = Secondary && sec_ext[sec_prev_idx];
  assign old_chips = window_q ^ (before_wrap_q & {WindowChips{sec_bit0_q}}) ^
      (~before_wrap_q & {WindowChips{sec_bit1_q}});
  assign old_at_wrap = 1'(old_chips >> wrap_off_q);
  assign new_chips = (window_q ^ {WindowChips{sec_new}}) << wrap_off_q;

  always_ff @(posedge clk) begin
    if (state_q == GEN_RESPOND) begin
      rsp_q.chips <= switched_q ? ((old_chips_q & before_wrap_q) | (new_chips & ~before_wrap_q)) :
          old_chips;
      rsp_q.wrap <= wrap_q;
      rsp_q.wrap_off <= wrap_q ? wrap_off_q : '0;
      rsp_q.next.period <= next_period_q;
      rsp_q.next.chip <= next_chip_q;
      rsp_q.next.sec <= (switched_q && (adv_q >= wrap_off_q)) ? req_q.sw.sec : next_sec_q;
      rsp_q.next.lfsr_a <= next_lfsr_a_q;
      rsp_q.next.lfsr_b <= next_lfsr_b_q;
      rsp_q.next.count_a <= next_count_a_q;
      rsp_q.next.count_b <= next_count_b_q;
      rsp_q.switched <= switched_q;
      rsp_q.old_next <= switched_q && old_next_q;
      rsp_q.new_prev <= switched_q && ((cfg_q.memory ? tail_mem_q : tail_chip) ^ sec_prev);
      rsp_q.advance <= adv_q;
      rsp_q.sw_sample <= sw_sample_q;
    end
  end

endmodule

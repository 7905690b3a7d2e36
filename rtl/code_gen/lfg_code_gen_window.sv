// Chip window generator of one engine
//
// A request brings the code state at the window base. We read the channel's
// bank entry, then for an LFSR code find the eight-chip matrix, the output rows
// and the seed's first eight states (four cycles) and run 20 groups of eight
// chips, each chip one parity of the group's start state. A memory code reads
// three code RAM words and shifts them into place. The secondary code is
// applied last, and the state at base + advance is captured on the way.
module lfg_code_gen_window
  import lfg_pkg::*;
  import lfg_code_gen_pkg::*;
#(
    // The acquisition fill wants the bare primary code
    parameter bit Secondary = 1'b1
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

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_CFG_REQ,
    GEN_CFG_DATA,
    GEN_POWERS,
    GEN_GROUPS,
    GEN_MEM_READ,
    GEN_MEM_SHIFT,
    GEN_RESPOND
  } gen_state_e;

  localparam int unsigned MemWordsPerWindow = 3;
  localparam int unsigned MemIdxW = 2;
  localparam int unsigned SecExtW = 1 << SecIdxW;
  localparam int unsigned WinOffMax = WindowChips;

  typedef logic [GroupChips-1:0][LfsrW-1:0] group_states_t;

  gen_state_e                   state_q;
  logic                         up_q;
  chip_req_t                    req_q;
  // The source and Galois bits are used as the entry arrives, not from here
  /* verilator lint_off UNUSEDSIGNAL */
  code_cfg_t                    cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Derived once per request
  logic       [  CodeSpanW-1:0] to_wrap;
  logic       [    WinOffW-1:0] wrap_clamp;
  logic       [WindowChips-1:0] before_wrap;
  logic       [WindowChips-1:0] before_wrap_q;
  logic                         sec_bit0_q;
  logic                         sec_bit1_q;
  logic                         wrap_q;
  logic       [    WinOffW-1:0] wrap_off_q;
  logic       [  CodeSpanW-1:0] next_sum;
  logic       [      ChipW-1:0] next_chip_q;
  logic       [    PeriodW-1:0] next_period_q;
  logic       [    SecIdxW-1:0] next_sec_q;
  logic       [    SecIdxW-1:0] sec_after;
  logic       [    SecExtW-1:0] sec_ext;

  // Powers of both registers
  logic                         powers_start;
  logic                         powers_busy_a;
  logic                         powers_busy_b;
  logic                         powers_last;
  logic       [  GroupPosW-1:0] power_a;
  logic       [  GroupPosW-1:0] power_b;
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
  logic         [       ChipW-1:0] group_chip_q;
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
          state_q <= cfg_rd_data.memory ? GEN_MEM_READ : GEN_POWERS;
        end
        GEN_POWERS: begin
          if (powers_last) begin
            state_q <= GEN_GROUPS;
          end
        end
        GEN_GROUPS: begin
          if (group_q == GroupIdxW'(WindowGroups - 1)) begin
            state_q <= GEN_RESPOND;
          end
        end
        GEN_MEM_READ: begin
          if (code_gnt_q && (mem_received_q == MemIdxW'(MemWordsPerWindow - 1))) begin
            state_q <= GEN_MEM_SHIFT;
          end
        end
        GEN_MEM_SHIFT: begin
          state_q <= GEN_RESPOND;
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

  logic unused_switch;
  assign unused_switch = ^{req_q.sw, req_q.sw_rate, req_q.code_frac, req_q.code_fw, req_q.sw_code_fw};

  // Request and configuration
  always_ff @(posedge clk) begin
    if (chip.req_valid && chip.req_ready) begin
      req_q <= chip.req;
    end
    if (state_q == GEN_CFG_DATA) begin
      cfg_q <= cfg_rd_data;
    end
  end

  // The first read is asked for in the acceptance cycle
  assign cfg_rd_req = (state_q == GEN_CFG_REQ) || (chip.req_valid && chip.req_ready);
  assign cfg_rd_addr = (state_q == GEN_CFG_REQ) ? {req_q.chan[ChanIdxW-1:0], req_q.bank} :
      {chip.req.chan[ChanIdxW-1:0], chip.req.bank};
  assign powers_last = powers_busy_a && (power_a == GroupPosW'(GroupChips - PowerSteps));
  assign powers_start = (state_q == GEN_CFG_DATA) && !cfg_rd_data.memory;

  // Period boundary and next base
  always_comb begin
    sec_ext    = SecExtW'(cfg_q.sec_code);
    sec_after  = (req_q.base.sec + 1'b1 == cfg_q.sec_len) ? '0 : req_q.base.sec + 1'b1;
    to_wrap    = CodeSpanW'(cfg_q.code_len) - CodeSpanW'(req_q.base.chip);
    wrap_clamp = (to_wrap < CodeSpanW'(WinOffMax)) ? WinOffW'(to_wrap) : WinOffW'(WinOffMax);
    next_sum   = CodeSpanW'(req_q.base.chip) + CodeSpanW'(req_q.advance);
    for (int offset = 0; offset < WindowChips; offset++) begin
      before_wrap[offset] = (WinOffW'(offset) < wrap_clamp);
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == GEN_POWERS) || (state_q == GEN_MEM_READ)) begin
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

  // Register powers
  lfg_code_gen_powers u_powers_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (powers_start),
      .feedback (cfg_rd_data.lfsr_a.feedback),
      .galois   (cfg_rd_data.galois_a),
      .seed     (cfg_rd_data.lfsr_a.seed),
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
      .feedback (cfg_rd_data.lfsr_b.feedback),
      .galois   (cfg_rd_data.galois_b),
      .seed     (cfg_rd_data.lfsr_b.seed),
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
      if (req_q.advance[GroupPosW-1:0] == power_a) begin
        partial_a_q <= even_cols_a;
      end
      if (req_q.advance[GroupPosW-1:0] == power_a + 1'b1) begin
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
      if (req_q.advance[GroupPosW-1:0] == power_b) begin
        partial_b_q <= even_cols_b;
      end
      if (req_q.advance[GroupPosW-1:0] == power_b + 1'b1) begin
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
              partial_a_q, req_q.advance[GroupPosW-1:0], chips_a, lfsr_a_next, count_a_next,
              lfsr_a_at_advance, count_a_at_advance);
    run_group(lfsr_b_q, count_b_q, reloads_b, rows_b_q, seed_states_b_q, seed_outs_b_q, jump_b,
              partial_b_q, req_q.advance[GroupPosW-1:0], chips_b, lfsr_b_next, count_b_next,
              lfsr_b_at_advance, count_b_at_advance);
    group_chips  = chips_a ^ (cfg_q.combine ? chips_b : '0);
    capture_next = (state_q == GEN_GROUPS) && (WinOffW'(group_q) == (req_q.advance >> GroupPosW));
  end

  always_ff @(posedge clk) begin
    if (state_q == GEN_POWERS) begin
      group_q              <= '0;
      group_chip_q         <= req_q.base.chip;
      count_a_q            <= req_q.base.count_a;
      count_b_q            <= req_q.base.count_b;
      lfsr_a_q             <= req_q.base.lfsr_a;
      lfsr_b_q             <= req_q.base.lfsr_b;
      to_period_end_q      <= CodeSpanW'(cfg_q.code_len) - CodeSpanW'(req_q.base.chip) - 1'b1;
      len_less_group_q     <= CodeSpanW'(cfg_q.code_len) - CodeSpanW'(GroupChips);
      to_reset_a_q         <= cfg_q.lfsr_a.reset_len - req_q.base.count_a - 1'b1;
      to_reset_b_q         <= cfg_q.lfsr_b.reset_len - req_q.base.count_b - 1'b1;
      reset_less_group_a_q <= cfg_q.lfsr_a.reset_len - ChipW'(GroupChips);
      reset_less_group_b_q <= cfg_q.lfsr_b.reset_len - ChipW'(GroupChips);
    end else if (state_q == GEN_GROUPS) begin
      to_period_end_q <= period_ends ? len_less_group_q + CodeSpanW'(period_end_pos) :
          to_period_end_q - CodeSpanW'(GroupChips);
      to_reset_a_q <= to_reset_a_next;
      to_reset_b_q <= to_reset_b_next;
      group_q <= group_q + 1'b1;
      group_chip_q <= period_ends ? ChipW'(GroupChips - 1) - ChipW'(period_end_pos) :
          group_chip_q + ChipW'(GroupChips);
      count_a_q <= count_a_next;
      count_b_q <= count_b_next;
      lfsr_a_q <= lfsr_a_next;
      lfsr_b_q <= lfsr_b_next;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == GEN_MEM_READ) begin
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
  assign mem_first_addr = cfg_q.mem_base + CodeRamAddrW'(req_q.base.chip >> ChipInWordW);
  assign code_rd_req = (state_q == GEN_MEM_READ) && (mem_issued_q != MemIdxW'(MemWordsPerWindow));

  always_comb begin
    case (mem_issued_q)
      MemIdxW'(0): code_rd_addr = mem_first_addr;
      MemIdxW'(1): code_rd_addr = mem_first_addr + 1'b1;
      default:     code_rd_addr = cfg_q.mem_base;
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
        default:     mem_head_q <= code_rd_data[WindowChips-1:0];
      endcase
    end
  end

  assign mem_tail    = WindowChips'({mem_word1_q, mem_word0_q} >> req_q.base.chip[ChipInWordW-1:0]);
  assign mem_wrapped = mem_head_q << wrap_off_q;

  // Window
  always_ff @(posedge clk) begin
    if (state_q == GEN_GROUPS) begin
      window_q <= {group_chips, window_q[WindowChips-1:GroupChips]};
    end else if (state_q == GEN_MEM_SHIFT) begin
      window_q <= (mem_tail & before_wrap_q) | (mem_wrapped & ~before_wrap_q);
    end
  end

  // Response
  always_ff @(posedge clk) begin
    if (state_q == GEN_RESPOND) begin
      rsp_q.chips <= window_q ^ (before_wrap_q & {WindowChips{sec_bit0_q}}) ^
          (~before_wrap_q & {WindowChips{sec_bit1_q}});
      rsp_q.wrap <= wrap_q;
      rsp_q.wrap_off <= wrap_q ? wrap_off_q : '0;
      rsp_q.next.period <= next_period_q;
      rsp_q.next.chip <= next_chip_q;
      rsp_q.next.sec <= next_sec_q;
      rsp_q.next.lfsr_a <= next_lfsr_a_q;
      rsp_q.next.lfsr_b <= next_lfsr_b_q;
      rsp_q.next.count_a <= next_count_a_q;
      rsp_q.next.count_b <= next_count_b_q;
      rsp_q.switched <= 1'b0;
      rsp_q.old_next <= 1'b0;
      rsp_q.new_prev <= 1'b0;
      rsp_q.advance <= req_q.advance;
      rsp_q.sw_sample <= (SampleInBlockW + 1)'(SamplesPerBlock);
    end
  end

endmodule

// Seek generator: code state at the window base after an advance of many chips
//
// We add the advance to the prompt chip and reduce the sum by long division,
// one quotient bit a cycle. The base sits two chips behind the new prompt, and
// each register's state is its seed stepped to its count with its jump matrix.
module lfg_code_gen_seek
  import lfg_pkg::*;
  import lfg_code_gen_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           lfg_seek_if.generator                seek,
    output logic                                cfg_rd_req,
    output logic                 [CfgAddrW-1:0] cfg_rd_addr,
    input  logic                                cfg_rd_gnt,
    input  code_cfg_t                           cfg_rd_data
);

  typedef enum logic [3:0] {
    SEEK_IDLE,
    SEEK_CFG_REQ,
    SEEK_CFG_DATA,
    SEEK_ADD_HIGH,
    SEEK_DIVIDE,
    SEEK_ADJUST,
    SEEK_BASE,
    SEEK_REDUCE,
    SEEK_JUMP,
    SEEK_RESPOND
  } seek_state_e;

  localparam int unsigned SumHighW = SeekSumW - SeekSumLowW;
  localparam int unsigned ChipStepW = $clog2(ChipW + 1);
  localparam int unsigned SecRemW = SecIdxW + 1;

  typedef logic [GroupChips-1:0][LfsrW-1:0] group_states_t;

  seek_state_e                    state_q;
  logic                           up_q;
  logic                           err_q;
  logic        [    ChanIdxW-1:0] chan_q;
  logic                           bank_q;
  logic        [       ChipW-1:0] chip_q;
  logic        [     SecIdxW-1:0] sec_q;
  logic        [     PeriodW-1:0] period_q;
  logic        [SeekAdvanceW-1:0] advance_q;
  // Only the lengths and the source bit are used from here
  /* verilator lint_off UNUSEDSIGNAL */
  code_cfg_t                      cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Long division
  logic        [   SeekSumLowW:0] sum_low_q;
  logic        [    SeekSumW-1:0] dividend_q;
  logic        [   SeekStepW-1:0] steps_q;
  logic        [       ChipW-1:0] remainder_q;
  logic        [         ChipW:0] trial;
  logic                           quotient_bit;
  logic        [       ChipW-1:0] remainder_next;
  logic        [     PeriodW-1:0] quotient_q;
  logic        [     SecIdxW-1:0] sec_remainder_q;
  logic        [     SecRemW-1:0] sec_trial;
  logic        [     SecIdxW-1:0] sec_remainder_next;
  logic        [     SecRemW-1:0] sec_sum;

  // Base and register counts
  logic        [       ChipW-1:0] prompt_chip_q;
  logic                           cross_back_q;
  logic        [     PeriodW-1:0] quotient_adj_q;
  logic        [     PeriodW-1:0] period_new_q;
  logic        [       ChipW-1:0] base_chip_q;
  logic        [   ChipStepW-1:0] chip_steps_q;
  logic        [       ChipW-1:0] count_a_q;
  logic        [       ChipW-1:0] count_b_q;
  logic        [         ChipW:0] trial_a;
  logic        [         ChipW:0] trial_b;
  logic        [       LfsrW-1:0] lfsr_a_q;
  logic        [       LfsrW-1:0] lfsr_b_q;
  logic        [  JumpCountW-1:0] jumps_a_q;
  logic        [  JumpCountW-1:0] jumps_b_q;

  // Powers
  logic                           powers_start;
  logic                           powers_busy_a;
  logic                           powers_busy_b;
  logic        [   GroupPosW-1:0] power_a;
  logic        [   GroupPosW-1:0] power_b;
  lfsr_matrix_t even_cols_a_unused, odd_cols_a_unused, jump_a;
  lfsr_matrix_t even_cols_b_unused, odd_cols_b_unused, jump_b;
  logic [LfsrW-1:0] even_seed_a, odd_seed_a;
  logic [LfsrW-1:0] even_seed_b, odd_seed_b;
  group_states_t seed_states_a_q, seed_states_b_q;

  logic        rsp_valid_q;
  code_state_t rsp_base_q;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= SEEK_IDLE;
      up_q        <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      up_q        <= 1'b1;
      rsp_valid_q <= 1'b0;
      case (state_q)
        SEEK_IDLE: begin
          if (seek.req_valid && seek.req_ready) begin
            state_q <= (seek.chan < ChanW'(NumChannels)) ? SEEK_CFG_REQ : SEEK_RESPOND;
          end
        end
        SEEK_CFG_REQ: begin
          if (cfg_rd_gnt) begin
            state_q <= SEEK_CFG_DATA;
          end
        end
        SEEK_CFG_DATA: state_q <= SEEK_ADD_HIGH;
        SEEK_ADD_HIGH: state_q <= SEEK_DIVIDE;
        SEEK_DIVIDE: begin
          if (steps_q == SeekStepW'(SeekSumW - 1)) begin
            state_q <= SEEK_ADJUST;
          end
        end
        SEEK_ADJUST: state_q <= SEEK_BASE;
        SEEK_BASE: state_q <= cfg_q.memory ? SEEK_RESPOND : SEEK_REDUCE;
        SEEK_REDUCE: begin
          if (chip_steps_q == ChipStepW'(ChipW - 1)) begin
            state_q <= SEEK_JUMP;
          end
        end
        SEEK_JUMP: begin
          if ((jumps_a_q == '0) && (jumps_b_q == '0)) begin
            state_q <= SEEK_RESPOND;
          end
        end
        default: begin
          state_q     <= SEEK_IDLE;
          rsp_valid_q <= 1'b1;
        end
      endcase
    end
  end

  assign seek.req_ready = rst_n && up_q && (state_q == SEEK_IDLE);
  assign seek.rsp_valid = rsp_valid_q;
  assign seek.rsp_base = rsp_base_q;
  assign seek.rsp_err = err_q;

  assign cfg_rd_req = (state_q == SEEK_CFG_REQ);
  assign cfg_rd_addr = {chan_q, bank_q};
  assign powers_start = (state_q == SEEK_CFG_DATA) && !cfg_rd_data.memory;

  always_ff @(posedge clk) begin
    if (state_q == SEEK_CFG_DATA) begin
      cfg_q <= cfg_rd_data;
    end
  end

  // Division steps, with the quotient reduced by the secondary length alongside
  always_comb begin
    trial = {remainder_q, dividend_q[SeekSumW-1]};
    quotient_bit = (trial >= (ChipW + 1)'(cfg_q.code_len));
    remainder_next = quotient_bit ? ChipW'(trial - (ChipW + 1)'(cfg_q.code_len)) : ChipW'(trial);
    sec_trial = {sec_remainder_q, quotient_bit};
    sec_remainder_next = (sec_trial >= SecRemW'(cfg_q.sec_len)) ?
        SecIdxW'(sec_trial - SecRemW'(cfg_q.sec_len)) : SecIdxW'(sec_trial);
    sec_sum = SecRemW'(sec_q) + SecRemW'(sec_remainder_q);
    trial_a = {count_a_q, base_chip_q[ChipW-1]};
    trial_b = {count_b_q, base_chip_q[ChipW-1]};
  end

  always_ff @(posedge clk) begin
    case (state_q)
      SEEK_IDLE: begin
        if (seek.req_valid && seek.req_ready) begin
          chan_q    <= seek.chan[ChanIdxW-1:0];
          bank_q    <= seek.bank;
          chip_q    <= seek.chip;
          sec_q     <= seek.sec;
          period_q  <= seek.period;
          advance_q <= seek.advance;
          err_q     <= (seek.chan >= ChanW'(NumChannels));
        end
      end
      SEEK_CFG_DATA: begin
        sum_low_q <= (SeekSumLowW + 1)'(advance_q[SeekSumLowW-1:0]) + (SeekSumLowW + 1)'(chip_q);
      end
      SEEK_ADD_HIGH: begin
        dividend_q <= {
          SumHighW'(advance_q[SeekAdvanceW-1:SeekSumLowW]) + SumHighW'(sum_low_q[SeekSumLowW]),
          sum_low_q[SeekSumLowW-1:0]
        };
        steps_q <= '0;
        remainder_q <= '0;
        quotient_q <= '0;
        sec_remainder_q <= '0;
      end
      SEEK_DIVIDE: begin
        dividend_q      <= dividend_q << 1;
        steps_q         <= steps_q + 1'b1;
        remainder_q     <= remainder_next;
        quotient_q      <= {quotient_q[PeriodW-2:0], quotient_bit};
        sec_remainder_q <= sec_remainder_next;
      end
      SEEK_ADJUST: begin
        prompt_chip_q <= remainder_q;
        cross_back_q <= (remainder_q < ChipW'(WindowLead));
        quotient_adj_q <= quotient_q - PeriodW'(remainder_q < ChipW'(WindowLead));
        sec_q         <= (sec_sum >= SecRemW'(cfg_q.sec_len)) ?
            SecIdxW'(sec_sum - SecRemW'(cfg_q.sec_len)) : SecIdxW'(sec_sum);
      end
      SEEK_BASE: begin
        chip_steps_q <= '0;
        count_a_q    <= '0;
        count_b_q    <= '0;
        lfsr_a_q     <= '0;
        lfsr_b_q     <= '0;
        if (!cross_back_q) begin
          base_chip_q <= prompt_chip_q - ChipW'(WindowLead);
        end else begin
          base_chip_q <= prompt_chip_q + cfg_q.code_len - ChipW'(WindowLead);
          sec_q       <= (sec_q == '0) ? cfg_q.sec_len - 1'b1 : sec_q - 1'b1;
        end
      end
      SEEK_REDUCE: begin
        chip_steps_q <= chip_steps_q + 1'b1;
        base_chip_q <= {base_chip_q[ChipW-2:0], base_chip_q[ChipW-1]};
        count_a_q    <= (trial_a >= (ChipW + 1)'(cfg_q.lfsr_a.reset_len)) ?
            ChipW'(trial_a - (ChipW + 1)'(cfg_q.lfsr_a.reset_len)) : ChipW'(trial_a);
        count_b_q    <= (trial_b >= (ChipW + 1)'(cfg_q.lfsr_b.reset_len)) ?
            ChipW'(trial_b - (ChipW + 1)'(cfg_q.lfsr_b.reset_len)) : ChipW'(trial_b);
      end
      default: ;
    endcase

    // Registers start at the seed state of the count's low bits and jump the rest
    if ((state_q == SEEK_REDUCE) || (state_q == SEEK_JUMP)) begin
      if (state_q == SEEK_REDUCE) begin
        lfsr_a_q  <= seed_states_a_q[trial_a >= (ChipW + 1)'(cfg_q.lfsr_a.reset_len) ?
            GroupPosW'(trial_a - (ChipW + 1)'(cfg_q.lfsr_a.reset_len)) : GroupPosW'(trial_a)];
        lfsr_b_q  <= seed_states_b_q[trial_b >= (ChipW + 1)'(cfg_q.lfsr_b.reset_len) ?
            GroupPosW'(trial_b - (ChipW + 1)'(cfg_q.lfsr_b.reset_len)) : GroupPosW'(trial_b)];
        jumps_a_q <= (trial_a >= (ChipW + 1)'(cfg_q.lfsr_a.reset_len)) ?
            JumpCountW'((trial_a - (ChipW + 1)'(cfg_q.lfsr_a.reset_len)) >> GroupPosW) :
            JumpCountW'(trial_a >> GroupPosW);
        jumps_b_q <= (trial_b >= (ChipW + 1)'(cfg_q.lfsr_b.reset_len)) ?
            JumpCountW'((trial_b - (ChipW + 1)'(cfg_q.lfsr_b.reset_len)) >> GroupPosW) :
            JumpCountW'(trial_b >> GroupPosW);
      end else begin
        if (jumps_a_q != '0) begin
          lfsr_a_q  <= matrix_apply(jump_a, lfsr_a_q);
          jumps_a_q <= jumps_a_q - 1'b1;
        end
        if (jumps_b_q != '0) begin
          lfsr_b_q  <= matrix_apply(jump_b, lfsr_b_q);
          jumps_b_q <= jumps_b_q - 1'b1;
        end
      end
    end
  end

  // The new period is summed every cycle, so no state mux follows the adder
  always_ff @(posedge clk) begin
    period_new_q <= period_q + quotient_adj_q;
  end

  // Register powers. A register's count is the base chip reduced by its reset
  // length, and its state steps eight chips a cycle.
  lfg_code_gen_powers u_powers_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (powers_start),
      .feedback (cfg_rd_data.lfsr_a.feedback),
      .galois   (cfg_rd_data.galois_a),
      .seed     (cfg_rd_data.lfsr_a.seed),
      .busy     (powers_busy_a),
      .power    (power_a),
      .even_cols(even_cols_a_unused),
      .even_seed(even_seed_a),
      .odd_cols (odd_cols_a_unused),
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
      .even_cols(even_cols_b_unused),
      .even_seed(even_seed_b),
      .odd_cols (odd_cols_b_unused),
      .odd_seed (odd_seed_b),
      .jump     (jump_b)
  );

  always_ff @(posedge clk) begin
    if (powers_busy_a) begin
      seed_states_a_q[power_a]   <= even_seed_a;
      seed_states_a_q[power_a+1] <= odd_seed_a;
    end
    if (powers_busy_b) begin
      seed_states_b_q[power_b]   <= even_seed_b;
      seed_states_b_q[power_b+1] <= odd_seed_b;
    end
  end

  // Response
  always_ff @(posedge clk) begin
    if (state_q == SEEK_RESPOND) begin
      if (err_q) begin
        rsp_base_q <= '0;
      end else begin
        rsp_base_q.period  <= period_new_q;
        rsp_base_q.chip    <= base_chip_q;
        rsp_base_q.sec     <= sec_q;
        rsp_base_q.lfsr_a  <= lfsr_a_q;
        rsp_base_q.lfsr_b  <= lfsr_b_q;
        rsp_base_q.count_a <= count_a_q;
        rsp_base_q.count_b <= count_b_q;
      end
    end
  end

endmodule

// Arming of commits, one channel at a time
//
// A pending commit is armed once its channel stands at block B_eff. We read the
// channel's code state, ask the loop processor and the code generator for the
// lengths of both banks, then find the target period and its secondary index
// with two sequential reducers.
module lfg_reconfig_arm
  import lfg_pkg::*;
#(
    parameter int unsigned Channels = NumChannels
) (
    input logic clk,
    input logic rst_n,

    // Channels waiting to be armed and halts
    input  logic [Channels-1:0] waiting,
    input  logic [Channels-1:0] halt,
    input  logic [Channels-1:0] active,
    input  logic [Channels-1:0] guarded,
    output logic                busy,

    // B_eff of the commit, read one cycle after the pick
    output logic              beff_rd,
    output logic [ ChanW-1:0] beff_chan,
    input  logic [BlockW-1:0] beff,

    // Context read
    output logic                        ctx_req,
    input  logic                        ctx_valid,
    input  code_state_t                 ctx_code,
    input  logic        [CodeFracW-1:0] ctx_code_frac,
    input  logic        [    FreqW-1:0] ctx_code_fw,

    // Loop processor and code generator
    lfg_integ_if.rcfg           integ,
    lfg_code_query_if.requester query,

    // Guard snapshot through the sequencer request arbiter
    output logic              snap_req,
    output logic [BlockW-1:0] snap_block,
    input  logic              snap_sent,
    input  logic              snap_done,
    input  logic              snap_failed,
    output logic              snap_cancel,

    // Result
    output logic               arm_valid,
    output logic               arm_failed,
    output logic [  ChanW-1:0] arm_chan,
    output logic [PeriodW-1:0] arm_period,
    output logic [SecIdxW-1:0] arm_sec
);

  localparam int unsigned ModW = 9;
  localparam int unsigned ChanPadW = 2 ** ChanW;

  typedef enum logic [3:0] {
    ARM_IDLE,
    ARM_SELECT,
    ARM_PICK,
    ARM_GATHER,
    ARM_FIRST,
    ARM_OFFSET,
    ARM_TARGET_REDUCE,
    ARM_TARGET_WRAP,
    ARM_TARGET_STEP,
    ARM_TARGET,
    ARM_SEC_STEP,
    ARM_SEC_REDUCE,
    ARM_SNAP_REQ,
    ARM_SNAP_WAIT,
    ARM_DONE
  } arm_state_e;

  arm_state_e                 state_q;
  logic       [    ChanW-1:0] chan_q;
  logic                       aborted_q;
  logic                       guarded_q;
  logic                       old_bank_q;
  logic                       failed_q;
  logic                       arm_valid_q;

  // Gathered inputs
  logic                       ctx_done_q;
  logic                       integ_req_q;
  logic                       integ_done_q;
  logic                       query_req_q;
  logic                       query_new_q;
  logic                       query_done_q;
  logic       [  PeriodW-1:0] period_q;
  logic       [    ChipW-1:0] chip_q;
  logic       [  SecIdxW-1:0] sec_now_q;
  logic       [CodeFracW-1:0] code_frac_q;
  logic       [    FreqW-1:0] code_fw_q;
  logic       [  PeriodW-1:0] bit_start_q;
  logic       [IntegLenW-1:0] len_old_q;
  logic       [IntegLenW-1:0] len_new_q;
  logic       [    ChipW-1:0] code_len_old_q;
  logic       [  SecIdxW-1:0] sec_len_old_q;
  logic       [  SecIdxW-1:0] sec_len_new_q;
  logic       [   BlockW-1:0] beff_q;

  // Target
  logic       [    ChipW-1:0] wrap_chips;
  logic       [          1:0] first_step;
  logic       [          1:0] first_step_q;
  logic       [  PeriodW-1:0] offset_q;
  logic       [  PeriodW-1:0] first_q;
  logic       [     ModW-1:0] lcm_q;
  logic       [     ModW-1:0] step_q;
  logic       [  PeriodW-1:0] wrap_gap_q;
  logic       [  PeriodW-1:0] target_q;
  logic       [  PeriodW-1:0] sec_value_q;
  logic       [  SecIdxW-1:0] sec_q;

  // Reducers
  logic                       reduce_start_q;
  logic       [  PeriodW-1:0] reduce_value_q;
  logic       [     ModW-1:0] reduce_modulus_q;
  logic                       reduce_done;
  logic       [     ModW-1:0] reduce_rem;

  logic       [    ChanW-1:0] pick;
  logic       [ ChanPadW-1:0] halt_padded;
  logic       [ ChanPadW-1:0] active_padded;
  logic       [ ChanPadW-1:0] guarded_padded;
  logic                       halted;

  function automatic logic [ChanW-1:0] lowest(input logic [Channels-1:0] vector);
    logic [ChanW-1:0] index;
    index = '0;
    for (int bit_index = Channels - 1; bit_index >= 0; bit_index--) begin
      if (vector[bit_index]) begin
        index = ChanW'(bit_index);
      end
    end
    return index;
  endfunction

  function automatic logic legal_len(input logic [IntegLenW-1:0] length);
    return (length == 5'd1) || (length == 5'd2) || (length == 5'd4) || (length == 5'd5) ||
        (length == 5'd10) || (length == 5'd20);
  endfunction

  // a divides b, for the integration lengths only
  function automatic logic divides(input logic [IntegLenW-1:0] a, input logic [IntegLenW-1:0] b);
    return (a == 5'd1) || (a == b) || ((a == 5'd2) && ((b == 5'd4) || (b == 5'd10) ||
                                                       (b == 5'd20))) ||
        ((a == 5'd4) && (b == 5'd20)) || ((a == 5'd5) && ((b == 5'd10) || (b == 5'd20))) ||
        ((a == 5'd10) && (b == 5'd20));
  endfunction

  // Least common multiple of two integration lengths. Lengths outside the
  // legal set fall back to their product, which is still a common multiple.
  function automatic logic [ModW-1:0] lcm(input logic [IntegLenW-1:0] a,
                                          input logic [IntegLenW-1:0] b);
    logic [IntegLenW-1:0] left;
    logic [IntegLenW-1:0] right;
    left  = (a == '0) ? 5'd1 : a;
    right = (b == '0) ? 5'd1 : b;
    if (!legal_len(left) || !legal_len(right)) begin
      return ModW'(left * right);
    end else if (divides(left, right)) begin
      return ModW'(right);
    end else if (divides(right, left)) begin
      return ModW'(left);
    end else if ((left == 5'd2) || (right == 5'd2)) begin
      return ModW'(10);
    end
    return ModW'(20);
  endfunction

  // Only the position within the period matters here
  logic unused_ctx_code;
  assign unused_ctx_code = ^{ctx_code.lfsr_a, ctx_code.lfsr_b, ctx_code.count_a, ctx_code.count_b};

  // Per-channel views through mux trees on the registered channel
  assign halt_padded = ChanPadW'(halt);
  assign active_padded = ChanPadW'(active);
  assign guarded_padded = ChanPadW'(guarded);

  assign pick = lowest(waiting);
  assign halted = halt_padded[chan_q];

  // The first period to start at or after the block: the base period moves on
  // by one, and by two when the start after the base lies at or behind the
  // prompt's sample 0 and was dumped by the previous burst
  assign wrap_chips = code_len_old_q - chip_q;
  always_comb begin
    if (wrap_chips <= ChipW'(1)) begin
      first_step = 2'd2;
    end else if (wrap_chips == ChipW'(2)) begin
      first_step = (code_frac_q >= code_fw_q) ? 2'd2 : 2'd1;
    end else begin
      first_step = 2'd1;
    end
  end

  // Arming steps. A guarded commit has the sequencer write its guard snapshot
  // before the hold is released, and a snapshot that fails releases the hold
  // with the failure flag instead. A halt of the channel ends the arming.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= ARM_IDLE;
      chan_q       <= '0;
      aborted_q    <= 1'b0;
      guarded_q    <= 1'b0;
      old_bank_q   <= 1'b0;
      failed_q     <= 1'b0;
      arm_valid_q  <= 1'b0;
      ctx_done_q   <= 1'b0;
      integ_req_q  <= 1'b0;
      integ_done_q <= 1'b0;
      query_req_q  <= 1'b0;
      query_new_q  <= 1'b0;
      query_done_q <= 1'b0;
    end else begin
      arm_valid_q <= 1'b0;
      if (state_q != ARM_IDLE && halted) begin
        aborted_q <= 1'b1;
      end
      unique case (state_q)
        ARM_IDLE: begin
          aborted_q <= 1'b0;
          failed_q  <= 1'b0;
          if (waiting != '0) begin
            state_q <= ARM_SELECT;
            chan_q  <= pick;
          end
        end
        ARM_SELECT: begin
          state_q      <= ARM_PICK;
          guarded_q    <= guarded_padded[chan_q];
          old_bank_q   <= active_padded[chan_q];
          ctx_done_q   <= 1'b0;
          integ_req_q  <= 1'b1;
          integ_done_q <= 1'b0;
          query_req_q  <= 1'b1;
          query_new_q  <= 1'b0;
          query_done_q <= 1'b0;
        end
        ARM_PICK: begin
          beff_q  <= beff;
          state_q <= ARM_GATHER;
        end
        ARM_GATHER: begin
          if (ctx_done_q && integ_done_q && query_done_q) begin
            state_q <= aborted_q ? ARM_IDLE : ARM_FIRST;
          end
        end
        ARM_FIRST: begin
          first_step_q <= first_step;
          offset_q     <= period_q - bit_start_q;
          lcm_q        <= lcm(len_old_q, len_new_q);
          state_q      <= ARM_OFFSET;
        end
        ARM_OFFSET: begin
          first_q <= period_q + PeriodW'(first_step_q);
          state_q <= ARM_TARGET_REDUCE;
        end
        ARM_TARGET_REDUCE: begin
          wrap_gap_q <= bit_start_q - first_q;
          if (reduce_done) begin
            step_q  <= (reduce_rem == '0) ? '0 : lcm_q - reduce_rem;
            state_q <= ARM_TARGET_WRAP;
          end
        end
        // The count from the bit start is taken modulo 2^32, which is not a
        // multiple of 5, 10 or 20. When the count wraps to zero before the
        // next multiple of the common length, the wrap itself starts the target.
        ARM_TARGET_WRAP: begin
          if (wrap_gap_q < PeriodW'(step_q)) begin
            step_q <= ModW'(wrap_gap_q);
          end
          state_q <= ARM_TARGET_STEP;
        end
        ARM_TARGET_STEP: begin
          target_q <= first_q + PeriodW'(step_q);
          state_q  <= ARM_TARGET;
        end
        ARM_TARGET: begin
          sec_value_q <= target_q - period_q;
          state_q     <= ARM_SEC_STEP;
        end
        ARM_SEC_STEP: begin
          state_q <= ARM_SEC_REDUCE;
        end
        ARM_SEC_REDUCE: begin
          if (reduce_done) begin
            sec_q <= SecIdxW'(reduce_rem);
            if (aborted_q || halted) begin
              state_q <= ARM_IDLE;
            end else begin
              state_q     <= guarded_q ? ARM_SNAP_REQ : ARM_DONE;
              arm_valid_q <= !guarded_q;
            end
          end
        end
        ARM_SNAP_REQ: begin
          if (aborted_q || halted) begin
            state_q <= ARM_IDLE;
          end else if (snap_sent) begin
            state_q <= ARM_SNAP_WAIT;
          end
        end
        ARM_SNAP_WAIT: begin
          if (aborted_q || halted) begin
            state_q <= ARM_IDLE;
          end else if (snap_done) begin
            failed_q    <= snap_failed;
            arm_valid_q <= 1'b1;
            state_q     <= ARM_DONE;
          end
        end
        ARM_DONE: begin
          state_q <= ARM_IDLE;
        end
        default: state_q <= ARM_IDLE;
      endcase

      // Gathering, each request is held until its answer
      if (state_q == ARM_PICK || state_q == ARM_GATHER) begin
        if (ctx_valid) begin
          ctx_done_q <= 1'b1;
        end
        if (integ_req_q && integ.ack) begin
          integ_req_q  <= 1'b0;
          integ_done_q <= 1'b1;
        end
        if (query_req_q && query.ack) begin
          if (!query_new_q) begin
            query_new_q <= 1'b1;
          end else begin
            query_req_q  <= 1'b0;
            query_done_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_valid) begin
      period_q    <= ctx_code.period;
      chip_q      <= ctx_code.chip;
      sec_now_q   <= ctx_code.sec;
      code_frac_q <= ctx_code_frac;
      code_fw_q   <= ctx_code_fw;
    end
    if (integ_req_q && integ.ack) begin
      bit_start_q <= integ.bit_start;
      len_old_q   <= integ.len_old;
      len_new_q   <= integ.len_new;
    end
    if (query_req_q && query.ack) begin
      if (!query_new_q) begin
        code_len_old_q <= query.code_len;
        sec_len_old_q  <= query.sec_len;
      end else begin
        sec_len_new_q <= query.sec_len;
      end
    end
  end

  // Remainders of the offset by the common multiple and of the secondary
  // value by the new secondary length. The reducer's inputs are registered,
  // so it starts one cycle after the step that asks for it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reduce_start_q <= 1'b0;
    end else begin
      reduce_start_q <= (state_q == ARM_OFFSET) || (state_q == ARM_SEC_STEP);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ARM_OFFSET) begin
      reduce_value_q   <= offset_q + PeriodW'(first_step_q);
      reduce_modulus_q <= lcm_q;
    end else if (state_q == ARM_SEC_STEP) begin
      // Same secondary length: the old sequence runs on. Otherwise the new
      // code starts from the target period's number.
      reduce_value_q   <= (sec_len_old_q == sec_len_new_q) ?
          sec_value_q + PeriodW'(sec_now_q) : target_q;
      reduce_modulus_q <= ModW'(sec_len_new_q);
    end
  end

  lfg_reconfig_reduce #(
      .ValueW(PeriodW),
      .ModW  (ModW)
  ) u_reduce (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (reduce_start_q),
      .value    (reduce_value_q),
      .modulus  (reduce_modulus_q),
      .done     (reduce_done),
      .remainder(reduce_rem)
  );

  assign busy = (state_q != ARM_IDLE);
  assign beff_rd = (state_q == ARM_SELECT);
  assign beff_chan = chan_q;
  assign ctx_req = (state_q == ARM_PICK);
  assign integ.req = integ_req_q;
  assign integ.chan = chan_q;
  assign query.req = query_req_q;
  assign query.chan = chan_q;
  assign query.bank = query_new_q ? !old_bank_q : old_bank_q;
  assign snap_req = (state_q == ARM_SNAP_REQ) && !aborted_q && !halted;
  assign snap_block = beff_q;
  assign snap_cancel = ((state_q == ARM_SNAP_REQ) || (state_q == ARM_SNAP_WAIT)) &&
      (aborted_q || halted);
  // The arm pulse is registered, so a halt in its own cycle does not hold it
  // back, and the unit lets the halt win over it
  assign arm_valid = arm_valid_q;
  assign arm_failed = failed_q;
  assign arm_chan = chan_q;
  assign arm_period = target_q;
  assign arm_sec = sec_q;

endmodule

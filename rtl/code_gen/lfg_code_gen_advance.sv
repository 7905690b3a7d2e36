// Window advance of a burst that changes chip rate at a bank switch
//
// The switch sample n_d is the first sample whose prompt reaches the switch
// offset W, and the base then moves by E >> 32 with
// E = code_frac + n_d * V + (512 - n_d) * V2. We find n_d by a binary search
// and form E by shift and add, in 32 cycles a request.
module lfg_code_gen_advance
  import lfg_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic [   CodeFracW-1:0] code_frac,
    input  logic [       FreqW-1:0] code_fw,
    input  logic [       FreqW-1:0] sw_code_fw,
    input  logic [     WinOffW-1:0] wrap_off,
    output logic                    done,
    output logic                    found,
    output logic [SampleInBlockW:0] sample,
    output logic [     WinOffW-1:0] advance
);

  typedef enum logic [2:0] {
    ADV_IDLE,
    ADV_TRY_LOW,
    ADV_TRY_HIGH,
    ADV_SUM,
    ADV_FOLD,
    ADV_DONE
  } adv_state_e;

  localparam int unsigned NcoW = 32;
  localparam int unsigned HighW = 10;
  localparam int unsigned CountW = SampleInBlockW + 1;
  localparam int unsigned BitW = $clog2(CountW);
  localparam logic [WinOffW-1:0] PromptLead = WinOffW'(WindowLead);

  adv_state_e                      state_q;
  logic       [          NcoW-1:0] word_q;
  logic       [          NcoW-1:0] sw_word_q;
  logic       [       WinOffW-1:0] target_q;
  logic       [          BitW-1:0] bit_q;
  logic       [SampleInBlockW-1:0] below_q;
  logic                            near_q;
  logic                            passed_q;

  // Prompt of the largest sample known to lie before the switch, less the lead
  logic       [         HighW-1:0] sum_high_q;
  logic       [          NcoW-1:0] sum_low_q;
  logic       [         HighW-1:0] try_add_high_q;
  logic       [          NcoW-1:0] try_low_q;
  logic                            try_carry_q;
  logic       [         HighW-1:0] try_high;
  logic       [SampleInBlockW-1:0] below_last;

  // Shifted words. The search takes two cycles a bit because the prompt is 42
  // bits wide, and the low word's carry goes to the next cycle's high add. The
  // words move one place a cycle in registers, so each add takes its operands
  // straight from flops. The search and the sum step share one add, whose operand
  // is V << bit_q in the search and the current bit's multiple in the sum
  // step, while the next bit's V2 multiple and count bits wait beside it.
  logic       [    HighW+NcoW-1:0] add_word_q;
  logic       [    HighW+NcoW-1:0] next_word_q;
  logic       [        CountW-1:0] next_count_q;
  logic                            carry_q;
  logic                            sum_carry;
  logic       [          NcoW-1:0] sum_low;

  assign try_high = sum_high_q + try_add_high_q + HighW'(try_carry_q);
  assign below_last = below_q | SampleInBlockW'(try_high < HighW'(target_q));
  assign {sum_carry, sum_low} = {1'b0, sum_low_q} + {1'b0, add_word_q[NcoW-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ADV_IDLE;
    end else begin
      case (state_q)
        ADV_IDLE: begin
          if (start) begin
            state_q <= (wrap_off <= PromptLead) ? ADV_SUM : ADV_TRY_LOW;
          end
        end
        ADV_TRY_LOW: begin
          state_q <= ADV_TRY_HIGH;
        end
        ADV_TRY_HIGH: begin
          state_q <= (bit_q == '0) ? ADV_SUM : ADV_TRY_LOW;
        end
        ADV_SUM: begin
          if (bit_q == BitW'(CountW - 1)) begin
            state_q <= ADV_FOLD;
          end
        end
        ADV_FOLD: begin
          state_q <= ADV_DONE;
        end
        ADV_DONE: begin
          state_q <= ADV_IDLE;
        end
        default: begin
          state_q <= ADV_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      ADV_IDLE: begin
        if (start) begin
          word_q <= code_fw;
          sw_word_q <= sw_code_fw;
          target_q <= wrap_off - PromptLead;
          near_q <= (wrap_off <= PromptLead);
          passed_q   <= (wrap_off < PromptLead) || ((wrap_off == PromptLead) && (code_frac >= code_fw));
          below_q <= '0;
          sum_high_q <= '0;
          sum_low_q <= code_frac;
          carry_q <= 1'b0;
          bit_q <= (wrap_off <= PromptLead) ? BitW'(CountW) : BitW'(SampleInBlockW - 1);
          add_word_q <= (wrap_off <= PromptLead) ? '0 :
              (HighW + NcoW)'(code_fw) << (SampleInBlockW - 1);
          next_word_q <= (HighW + NcoW)'(sw_code_fw);
          next_count_q <= CountW'(SamplesPerBlock);
        end
      end
      ADV_TRY_LOW: begin
        {try_carry_q, try_low_q} <= {sum_carry, sum_low};
        try_add_high_q <= add_word_q[NcoW+:HighW];
      end
      ADV_TRY_HIGH: begin
        if (try_high < HighW'(target_q)) begin
          sum_high_q <= try_high;
          sum_low_q <= try_low_q;
          below_q[bit_q] <= 1'b1;
        end
        add_word_q <= add_word_q >> 1;
        if (bit_q == '0) begin
          bit_q <= BitW'(CountW);
          add_word_q <= (HighW + NcoW)'(word_q);
          next_word_q <= (HighW + NcoW)'(sw_word_q);
          next_count_q <= {1'b0, ~below_last};
        end else begin
          bit_q <= bit_q - 1'b1;
        end
      end
      ADV_SUM: begin
        sum_low_q <= sum_low;
        sum_high_q <= sum_high_q + add_word_q[NcoW+:HighW] + HighW'(carry_q);
        carry_q <= sum_carry;
        bit_q <= (bit_q == BitW'(CountW)) ? '0 : bit_q + 1'b1;
        add_word_q <= next_count_q[0] ? next_word_q : '0;
        next_word_q <= next_word_q << 1;
        next_count_q <= next_count_q >> 1;
      end
      ADV_FOLD: begin
        sum_high_q <= sum_high_q + HighW'(carry_q);
      end
      default: begin
      end
    endcase
  end

  // The count is the complement of the samples below the switch, 511 - x,
  // and it stays 512 when the prompt starts at or past the switch. The
  // switch sample is given even when the start was passed before. Such a start
  // was dumped by the burst before, and the rate then stays.
  assign done    = (state_q == ADV_DONE);
  assign found   = !passed_q && (near_q || (below_q != '1));
  assign sample  = near_q ? '0 : CountW'(below_q) + 1'b1;
  assign advance = WinOffW'(sum_high_q);

endmodule

// Sequential 48 x 32-bit unsigned multiplier for phase propagation
//
// Six 16 x 16-bit partial products are formed one per cycle and summed column
// by column into 16-bit result limbs, so no stage holds more than one multiply
// or one short add. A product takes 20 cycles, and one multiplier serves both
// the carrier and the code word because propagation is rare.
module lfg_meas_mul
  import lfg_meas_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    input  logic [ElapsedW-1:0] a,
    input  logic [   MulBW-1:0] b,
    output logic                done,
    output logic [ProductW-1:0] product
);

  localparam int unsigned LimbW = 16;
  localparam int unsigned ByteW = 8;
  localparam int unsigned Partials = 6;
  localparam int unsigned Steps = 12;
  localparam int unsigned TableSize = 16;
  localparam int unsigned PartSize = 8;
  localparam int unsigned Limbs = ProductW / LimbW;
  localparam int unsigned AccW = 20;
  localparam int unsigned CountW = 4;

  typedef enum logic [1:0] {
    MUL_IDLE = 2'd0,
    MUL_PART = 2'd1,
    MUL_SUM  = 2'd2
  } mul_state_e;

  // Limb pairs of the partial products after the first, in column order
  localparam logic [PartSize-1:0][1:0] NextA = {2'd0, 2'd0, 2'd0, 2'd2, 2'd1, 2'd2, 2'd0, 2'd1};
  localparam logic [PartSize-1:0][0:0] NextB = {1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1, 1'b0};

  // Column sums: partial product, upper half, last term of the column
  localparam logic [TableSize-1:0][2:0] StepPart = {
    3'd0, 3'd0, 3'd0, 3'd0, 3'd5, 3'd5, 3'd4, 3'd3, 3'd4, 3'd3, 3'd2, 3'd1, 3'd2, 3'd1, 3'd0, 3'd0
  };
  localparam logic [TableSize-1:0] StepHigh = 16'b0000_1_0_1_1_0_0_1_1_0_0_1_0;
  localparam logic [TableSize-1:0] StepEnd = 16'b0000_1_1_0_0_1_0_0_0_1_0_0_1;

  mul_state_e                                  state_q;
  logic       [       CountW-1:0]              count_q;
  logic       [     ElapsedW-1:0]              a_q;
  logic       [        MulBW-1:0]              b_q;
  logic       [     Partials-1:0][2*LimbW-1:0] part_q;
  logic       [        LimbW-1:0]              a_limb_q;
  logic       [        LimbW-1:0]              b_limb_q;
  logic       [        LimbW-1:0]              a_next;
  logic       [        LimbW-1:0]              b_next;
  logic       [      2*LimbW-1:0]              part;
  logic       [  LimbW+ByteW-1:0]              low_q;
  logic       [  LimbW+ByteW-1:0]              high_q;
  logic                                        part_valid_q;
  logic       [       CountW-1:0]              part_index_q;
  logic       [        LimbW-1:0]              term;
  logic       [         AccW-1:0]              acc_q;
  logic       [         AccW-1:0]              acc_sum;
  logic       [        Limbs-1:0][  LimbW-1:0] limb_q;
  logic       [$clog2(Limbs)-1:0]              column_q;
  logic                                        done_q;

  // Operand limbs of the next partial product, picked a cycle ahead. Each
  // partial product is two 16 x 8-bit products summed in the next cycle.
  always_comb begin
    unique case (NextA[count_q[2:0]])
      2'd0:    a_next = a_q[0*LimbW+:LimbW];
      2'd1:    a_next = a_q[1*LimbW+:LimbW];
      default: a_next = a_q[2*LimbW+:LimbW];
    endcase
    b_next = NextB[count_q[2:0]] ? b_q[LimbW+:LimbW] : b_q[0+:LimbW];
  end

  // The sum of the byte products lands in the first summing cycle at the
  // latest, well before the column steps read the last partial product
  assign part = (2 * LimbW)'(low_q) + {high_q, ByteW'(0)};

  // Column term, summed in a narrow accumulator
  always_comb begin
    term = '0;
    for (int index = 0; index < Partials; index++) begin
      if (StepPart[count_q] == 3'(index)) begin
        term = StepHigh[count_q] ? part_q[index][LimbW+:LimbW] : part_q[index][0+:LimbW];
      end
    end
  end

  assign acc_sum = acc_q + AccW'(term);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= MUL_IDLE;
      count_q  <= '0;
      column_q <= '0;
      acc_q    <= '0;
      done_q   <= 1'b0;
      part_valid_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      part_valid_q <= (state_q == MUL_PART);
      unique case (state_q)
        MUL_IDLE: begin
          if (start) begin
            state_q <= MUL_PART;
            count_q <= '0;
          end
        end
        MUL_PART: begin
          if (count_q == CountW'(Partials - 1)) begin
            state_q  <= MUL_SUM;
            count_q  <= '0;
            column_q <= '0;
            acc_q    <= '0;
          end else begin
            count_q <= count_q + 1'b1;
          end
        end
        MUL_SUM: begin
          if (StepEnd[count_q]) begin
            acc_q    <= acc_sum >> LimbW;
            column_q <= column_q + 1'b1;
          end else begin
            acc_q <= acc_sum;
          end
          if (count_q == CountW'(Steps - 1)) begin
            state_q <= MUL_IDLE;
            done_q  <= 1'b1;
          end else begin
            count_q <= count_q + 1'b1;
          end
        end
        default: state_q <= MUL_IDLE;
      endcase
    end
  end

  // Operands, partial products and result limbs
  always_ff @(posedge clk) begin
    if (state_q == MUL_IDLE && start) begin
      a_q      <= a;
      b_q      <= b;
      a_limb_q <= a[0+:LimbW];
      b_limb_q <= b[0+:LimbW];
    end else if (state_q == MUL_PART) begin
      a_limb_q <= a_next;
      b_limb_q <= b_next;
    end
    if (state_q == MUL_PART) begin
      low_q        <= a_limb_q * b_limb_q[0+:ByteW];
      high_q       <= a_limb_q * b_limb_q[ByteW+:ByteW];
      part_index_q <= count_q;
    end
    for (int index = 0; index < Partials; index++) begin
      if (part_valid_q && part_index_q == CountW'(index)) begin
        part_q[index] <= part;
      end
    end
    if (state_q == MUL_SUM && StepEnd[count_q]) begin
      limb_q[column_q] <= acc_sum[LimbW-1:0];
    end
  end

  assign done    = done_q;
  assign product = limb_q;

endmodule

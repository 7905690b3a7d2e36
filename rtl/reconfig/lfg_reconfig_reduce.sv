// Sequential remainder of a 32-bit value by a small modulus, one bit a cycle
module lfg_reconfig_reduce #(
    parameter int unsigned ValueW = 32,
    parameter int unsigned ModW   = 9
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic [ValueW-1:0] value,
    input  logic [  ModW-1:0] modulus,
    output logic              done,
    output logic [  ModW-1:0] remainder
);

  localparam int unsigned CountW = $clog2(ValueW + 1);

  logic              busy_q;
  logic              done_q;
  logic [ValueW-1:0] value_q;
  logic [  ModW-1:0] modulus_q;
  logic [  ModW-1:0] rem_q;
  logic [    ModW:0] shifted;
  logic [CountW-1:0] left_q;

  // The remainder stays below the modulus, so one compare and subtract per bit
  assign shifted = {rem_q, value_q[ValueW-1]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      done_q    <= 1'b0;
      value_q   <= '0;
      modulus_q <= '0;
      rem_q     <= '0;
      left_q    <= '0;
    end else begin
      done_q <= 1'b0;
      if (start) begin
        busy_q    <= 1'b1;
        value_q   <= value;
        modulus_q <= modulus;
        rem_q     <= '0;
        left_q    <= CountW'(ValueW);
      end else if (busy_q) begin
        value_q <= {value_q[ValueW-2:0], 1'b0};
        if ((modulus_q != '0) && (shifted >= {1'b0, modulus_q})) begin
          rem_q <= ModW'(shifted - {1'b0, modulus_q});
        end else begin
          rem_q <= ModW'(shifted);
        end
        left_q <= left_q - 1'b1;
        if (left_q == CountW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // A zero modulus leaves a zero remainder
  assign done      = done_q;
  assign remainder = (modulus_q == '0) ? '0 : rem_q;

endmodule

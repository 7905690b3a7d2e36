// Assertions on the record prompt and its block scale as a complete dump
// writes them to the front state
module lfg_loop_prompt_checker
  import lfg_pkg::*;
  import lfg_loop_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               write_en,
    input logic               complete,
    input logic [   SumW-1:0] sum_i,
    input logic [   SumW-1:0] sum_q,
    input logic [   AccW-1:0] prompt_i,
    input logic [   AccW-1:0] prompt_q,
    input logic [PscaleW-1:0] pscale
);

  localparam logic [PscaleW-1:0] PscaleMax = '1;
  localparam longint FieldMax = 2 ** (AccW - 1) - 1;
  localparam longint FieldMin = -(2 ** (AccW - 1));

  function automatic longint scaled(input logic [SumW-1:0] sum, input logic [PscaleW-1:0] shift);
    return longint'($signed(sum)) >>> shift;
  endfunction

  function automatic logic fits(input logic [SumW-1:0] sum, input logic [PscaleW-1:0] shift);
    return (scaled(sum, shift) <= FieldMax) && (scaled(sum, shift) >= FieldMin);
  endfunction

  // The field holds the scaled sum, or its limit where even the largest
  // scale leaves it too wide
  function automatic logic field_ok(input logic [SumW-1:0] sum, input logic [AccW-1:0] field,
                                    input logic [PscaleW-1:0] scale);
    if (fits(sum, scale)) return longint'($signed(field)) == scaled(sum, scale);
    if (scale != PscaleMax) return 1'b0;
    return longint'($signed(field)) == (sum[SumW-1] ? FieldMin : FieldMax);
  endfunction

  logic prompt_write;
  logic fields_ok;
  logic smaller_fits;

  assign prompt_write = write_en && complete;
  assign fields_ok = field_ok(sum_i, prompt_i, pscale) && field_ok(sum_q, prompt_q, pscale);
  assign smaller_fits = fits(sum_i, pscale - 1'b1) && fits(sum_q, pscale - 1'b1);

  a_prompt_fields :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) prompt_write |-> fields_ok);

  // A smaller scale would not have held both sums
  a_prompt_scale_smallest :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      prompt_write && (pscale != '0) |-> !smaller_fits);

  c_prompt_scaled :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) prompt_write && (pscale != '0));

endmodule

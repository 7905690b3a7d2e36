// Latch-based clock gate

// Behavioral model of an integrated clock gate. The enable is latched while
// the clock is low, so the gated clock never carries a glitch. Synthesis and
// elaboration treat this module as the clock gate cell.
module lfg_clk_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable | test_enable;
    end
  end

  assign gated_clk = clk & enable_latched;

endmodule

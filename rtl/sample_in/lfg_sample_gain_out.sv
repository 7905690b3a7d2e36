// Gain-word output register of one band in the sample domain
//
// A received word waits for its apply tick and goes to the port on the edge
// at which the tick counter becomes that tick minus one, so the front end
// forms the sample of the apply tick under the new word. A word that arrives
// with its edge already passed goes to the port on the next edge and is
// reported late to the core.
module lfg_sample_gain_out
  import lfg_pkg::*;
  import lfg_sample_gain_pkg::*;
(
    input logic             smp_clk,
    input logic             smp_rst_n,
    input logic [TickW-1:0] smp_tick,
    input logic             core_up,

    // Word from the core
    input logic             rx_valid,
    input logic [GainW-1:0] rx_word,
    input logic [TickW-1:0] rx_tick,

    // Late report towards the core
    output logic late_valid,
    input  logic late_ready,

    output logic [GainW-1:0] gain
);

  logic [GainW-1:0] port_q;
  logic             waiting_q;
  logic [GainW-1:0] wait_word_q;
  logic [TickW-1:0] wait_edge_q;
  logic             late_q;
  logic [TickW-1:0] take_edge;
  logic [TickW-1:0] before_edge;
  logic             late;
  logic             take_now;
  logic             due;

  // The port must take the word at the edge after the cycle in which the
  // counter shows t_a - 2.
  assign take_edge   = rx_tick - TickW'(1);
  assign before_edge = rx_tick - TickW'(2);
  assign late        = !tick_before(smp_tick, take_edge);
  assign take_now    = !tick_before(smp_tick, before_edge);
  assign due         = waiting_q && smp_tick == wait_edge_q;

  always_ff @(posedge smp_clk) begin
    if (!smp_rst_n) begin
      port_q    <= GainReset;
      waiting_q <= 1'b0;
    end else if (rx_valid) begin
      if (take_now) begin
        port_q    <= rx_word;
        waiting_q <= 1'b0;
      end else begin
        waiting_q <= 1'b1;
      end
    end else if (due) begin
      port_q    <= wait_word_q;
      waiting_q <= 1'b0;
    end else if (!core_up) begin
      waiting_q <= 1'b0;
    end
  end

  always_ff @(posedge smp_clk) begin
    if (rx_valid) begin
      wait_word_q <= rx_word;
      wait_edge_q <= before_edge;
    end
  end

  // Late report, held until the crossing takes it
  always_ff @(posedge smp_clk) begin
    if (!smp_rst_n) begin
      late_q <= 1'b0;
    end else if (rx_valid && late) begin
      late_q <= 1'b1;
    end else if (late_ready) begin
      late_q <= 1'b0;
    end
  end

  assign late_valid = late_q;
  assign gain       = port_q;

endmodule

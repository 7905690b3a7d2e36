// Round-robin pick of one engine's next ready channel
//
// A rotating priority encoder takes the lowest ready channel at or above the
// pointer, or the lowest ready channel when none is above it. The pick is
// registered, and the pointer moves past the picked channel only when the
// control logic confirms the issue, so a cancelled pick costs no turn.
module lfg_chan_sched_pick
  import lfg_pkg::*;
  import lfg_chan_sched_pkg::*;
#(
    parameter int unsigned Channels = NumChannels
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                take,
    input  logic [Channels-1:0] ready,
    input  logic                issued,
    output logic                pick_valid,
    output logic [   ChanW-1:0] pick_chan
);

  logic [   ChanW-1:0] pointer_q;
  logic [Channels-1:0] above;
  logic [Channels-1:0] upper;
  logic [   ChanW-1:0] upper_first;
  logic [   ChanW-1:0] any_first;
  logic                pick_valid_q;
  logic [   ChanW-1:0] pick_chan_q;

  function automatic logic [ChanW-1:0] lowest(input logic [Channels-1:0] vector);
    return lowest_set(ChanSpan'(vector));
  endfunction

  // Priority mask
  always_comb begin
    for (int bit_index = 0; bit_index < Channels; bit_index++) begin
      above[bit_index] = (ChanW'(bit_index) >= pointer_q);
    end
  end

  assign upper       = ready & above;
  assign upper_first = lowest(upper);
  assign any_first   = lowest(ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_chan_q  <= '0;
    end else begin
      pick_valid_q <= take && (|ready);
      pick_chan_q  <= (|upper) ? upper_first : any_first;
    end
  end

  // Pointer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (issued) begin
      pointer_q <= (pick_chan_q == ChanW'(Channels - 1)) ? '0 : pick_chan_q + 1'b1;
    end
  end

  assign pick_valid = pick_valid_q;
  assign pick_chan  = pick_chan_q;

endmodule

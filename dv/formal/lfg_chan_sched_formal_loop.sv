// Loop processor stand-in for the scheduler proofs
//
// It counts the events that each write-back leaves due per channel and
// retires the lowest channel with events due, at once when retire_now is
// asserted and at the latest RetireMax cycles after the events became due.
module lfg_chan_sched_formal_loop
  import lfg_pkg::*;
  import lfg_chan_sched_pkg::*;
#(
    parameter int unsigned Channels  = 4,
    parameter int unsigned RetireMax = 3
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               retire_now,
    input  logic [NumEngines-1:0]              wb_valid,
    input  logic [NumEngines-1:0][  ChanW-1:0] wb_chan,
    input  logic [NumEngines-1:0][EventsW-1:0] wb_events,
    output logic                               retire_valid,
    output logic [     ChanW-1:0]              retire_chan,
    output logic [  Channels-1:0][        2:0] owed,
    output logic [           2:0]              retire_wait
);

  logic             any_owed;
  logic [ChanW-1:0] owed_chan;

  always_comb begin
    any_owed  = 1'b0;
    owed_chan = '0;
    for (int chan = Channels - 1; chan >= 0; chan--) begin
      if (owed[chan] != '0) begin
        any_owed  = 1'b1;
        owed_chan = ChanW'(chan);
      end
    end
    retire_valid = any_owed && (retire_now || (retire_wait == 3'(RetireMax)));
    retire_chan  = owed_chan;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed        <= '0;
      retire_wait <= '0;
    end else begin
      retire_wait <= (retire_valid || !any_owed) ? '0 : retire_wait + 1'b1;
      for (int chan = 0; chan < Channels; chan++) begin
        owed[chan] <= owed[chan] +
            ((wb_valid[0] && wb_chan[0] == ChanW'(chan)) ? 3'(wb_events[0]) : 3'd0) +
            ((wb_valid[1] && wb_chan[1] == ChanW'(chan)) ? 3'(wb_events[1]) : 3'd0) -
            3'(retire_valid && retire_chan == ChanW'(chan));
      end
    end
  end

endmodule

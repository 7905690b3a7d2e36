// Dumps per channel against the code periods elapsed, from both engines' events
module lfg_tb_dump_count (
    input logic clk
);
  import lfg_pkg::*;

  typedef struct {
    bit                 latched;
    logic [PeriodW-1:0] latch_period;
    bit                 dumped;
    logic [PeriodW-1:0] dump_period;
    int unsigned        dumps;
  } count_t;

  count_t counts[NumChannels];
  longint unsigned latches_checked = 0;
  longint unsigned dumps_seen = 0;

  function automatic void restart(input int unsigned chan);
    counts[chan].latched = 1'b0;
    counts[chan].latch_period = '0;
    counts[chan].dumped = 1'b0;
    counts[chan].dump_period = '0;
    counts[chan].dumps = 0;
  endfunction

  function automatic void on_event(input int unsigned engine, input evt_t evt);
    int unsigned chan;
    logic [PeriodW-1:0] period;
    chan = int'(evt.chan);
    if (evt.kind == EVT_DUMP) begin
      period = evt.p.dump.period;
      dumps_seen++;
      if (counts[chan].dumped && period != counts[chan].dump_period + 1'b1) begin
        board.fail($sformatf(
                   "dump count: engine %0d channel %0d dump ends period %0d after period %0d",
                   engine,
                   chan,
                   period,
                   counts[chan].dump_period
                   ));
      end
      counts[chan].dumped = 1'b1;
      counts[chan].dump_period = period;
      counts[chan].dumps++;
      return;
    end

    // The latch lies in the period after the last one dumped, and its period
    // has moved on from the last latch by the dumps in between
    period = evt.p.latch.core.code_period;
    if (counts[chan].dumped && period != counts[chan].dump_period + 1'b1) begin
      board.fail($sformatf(
                 "dump count: channel %0d latch of epoch %0d in period %0d, last dump ended period %0d",
                 chan,
                 evt.p.latch.core.epoch,
                 period,
                 counts[chan].dump_period
                 ));
    end
    if (counts[chan].latched) begin
      if (PeriodW'(period - counts[chan].latch_period) != PeriodW'(counts[chan].dumps)) begin
        board.fail($sformatf(
                   "dump count: channel %0d %0d dumps between latches in periods %0d and %0d",
                   chan,
                   counts[chan].dumps,
                   counts[chan].latch_period,
                   period
                   ));
      end
      latches_checked++;
    end
    counts[chan].latched = 1'b1;
    counts[chan].latch_period = period;
    counts[chan].dumps = 0;
  endfunction

  initial begin
    for (int chan = 0; chan < NumChannels; chan++) restart(chan);
  end

  // A start, restore or rollback moves the code position without dumps, so its
  // context write starts the count afresh. The write lands only on a parked
  // channel, after every event of its earlier bursts.
  always @(posedge clk) begin
    if (dut.core_rst_n !== 1'b1) begin
      for (int chan = 0; chan < NumChannels; chan++) restart(chan);
    end else begin
      if (dut.ctx.wr_ack) restart(int'(dut.ctx.wr_chan));
      if (dut.evt0.valid) on_event(0, dut.evt0.evt);
      if (dut.evt1.valid) on_event(1, dut.evt1.evt);
    end
  end

  final begin
    $display("dump count: %0d dumps seen, %0d latches checked against the periods elapsed",
             dumps_seen, latches_checked);
  end

endmodule

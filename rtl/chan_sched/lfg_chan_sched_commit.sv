// Switch point of armed commits, switch dumps and commit completion
//
// Each engine reads the target period and secondary index of the channel it
// issues from its own copy of the switch table. Descriptors handed to an engine
// are remembered in order, so each write-back is matched with the switch its
// burst ran under.
module lfg_chan_sched_commit
  import lfg_pkg::*;
  import lfg_chan_sched_pkg::*;
#(
    parameter int unsigned Channels = NumChannels
) (
    input logic clk,
    input logic rst_n,

    // Arming
    input logic                arm_valid,
    input logic [   ChanW-1:0] arm_chan,
    input logic [ PeriodW-1:0] arm_period,
    input logic [ SecIdxW-1:0] arm_sec,
    input logic [Channels-1:0] armed,

    // Issue and switch table read, data in the cycle after the issue
    input  logic [NumEngines-1:0]              issue,
    input  logic [NumEngines-1:0][  ChanW-1:0] issue_chan,
    output logic [NumEngines-1:0][PeriodW-1:0] sw_period,
    output logic [NumEngines-1:0][SecIdxW-1:0] sw_sec,

    // Descriptors and write-backs
    input logic        [NumEngines-1:0] handover,
    input burst_desc_t [NumEngines-1:0] desc,
    input logic        [NumEngines-1:0] wb_valid,
    input burst_wb_t   [NumEngines-1:0] wb,

    // Outcome
    output logic [NumEngines-1:0]            complete_valid,
    output logic [NumEngines-1:0][ChanW-1:0] complete_chan,
    output logic [  Channels-1:0]            switched
);

  localparam int unsigned AddrW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned EntryW = PeriodW + SecIdxW;
  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = 2;

  // Bursts handed to each engine and not yet written back: one waiting for
  // its write-back, one running and one taken ahead
  logic [NumEngines-1:0][  Depth-1:0][  ChanW-1:0] fifo_chan_q;
  logic [NumEngines-1:0][  Depth-1:0]              fifo_sw_q;
  logic [NumEngines-1:0][  Depth-1:0][PeriodW-1:0] fifo_period_q;
  logic [NumEngines-1:0][   PtrW-1:0]              head_q;
  logic [NumEngines-1:0][   PtrW-1:0]              tail_q;

  logic [NumEngines-1:0]                           head_sw;
  logic [NumEngines-1:0][PeriodW-1:0]              head_period;
  logic [NumEngines-1:0][PeriodW-1:0]              ahead;
  logic [NumEngines-1:0]                           completes;
  logic [NumEngines-1:0]                           sw_dump;
  logic [NumEngines-1:0]                           complete_valid_q;
  logic [NumEngines-1:0][  ChanW-1:0]              complete_chan_q;
  logic [  Channels-1:0]                           switched_q;

  // Switch tables, one per engine
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_table
    logic [EntryW-1:0] entry;

    lfg_ram_2p #(
        .DEPTH(Channels),
        .WIDTH(EntryW)
    ) u_table (
        .clk    (clk),
        .rd_en  (issue[engine]),
        .rd_addr(AddrW'(issue_chan[engine])),
        .rd_data(entry),
        .wr_en  (arm_valid && (arm_chan < ChanW'(Channels))),
        .wr_addr(AddrW'(arm_chan)),
        .wr_data({arm_period, arm_sec})
    );

    assign sw_period[engine] = entry[EntryW-1:SecIdxW];
    assign sw_sec[engine]    = entry[SecIdxW-1:0];
  end

  // Write-back against the oldest burst of the engine. A write-back whose next
  // window base lies in the target period or later completes the commit.
  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      head_sw[engine]     = fifo_sw_q[engine][head_q[engine]];
      head_period[engine] = fifo_period_q[engine][head_q[engine]];
      ahead[engine]       = wb[engine].st.code.period - head_period[engine];
      completes[engine]   = wb_valid[engine] && head_sw[engine] && !ahead[engine][PeriodW-1];
      sw_dump[engine]     = wb_valid[engine] && head_sw[engine] && wb[engine].sw_dump;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q           <= '0;
      tail_q           <= '0;
      fifo_sw_q        <= '0;
      complete_valid_q <= '0;
      complete_chan_q  <= '0;
    end else begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (handover[engine]) begin
          fifo_chan_q[engine][tail_q[engine]]   <= desc[engine].chan;
          fifo_sw_q[engine][tail_q[engine]]     <= desc[engine].sw.valid;
          fifo_period_q[engine][tail_q[engine]] <= desc[engine].sw.period;
          tail_q[engine]                        <= tail_q[engine] + 1'b1;
        end
        if (wb_valid[engine]) begin
          head_q[engine] <= head_q[engine] + 1'b1;
        end
        complete_valid_q[engine] <= completes[engine];
        complete_chan_q[engine]  <= wb[engine].chan;
      end
    end
  end

  // A switch dump that does not complete the commit moves the channel to the
  // new bank's engine from its next burst on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switched_q <= '0;
    end else begin
      for (int chan = 0; chan < Channels; chan++) begin
        for (int engine = 0; engine < NumEngines; engine++) begin
          if (sw_dump[engine] && !completes[engine] && (wb[engine].chan == ChanW'(chan))) begin
            switched_q[chan] <= 1'b1;
          end
        end
        for (int engine = 0; engine < NumEngines; engine++) begin
          if (completes[engine] && (wb[engine].chan == ChanW'(chan))) begin
            switched_q[chan] <= 1'b0;
          end
        end
        if (!armed[chan]) begin
          switched_q[chan] <= 1'b0;
        end
      end
    end
  end

  // The bound checker compares the queued channel with the write-back
  logic unused_fifo_chan;
  assign unused_fifo_chan = ^fifo_chan_q;

  assign complete_valid   = complete_valid_q;
  assign complete_chan    = complete_chan_q;
  assign switched         = switched_q;

endmodule

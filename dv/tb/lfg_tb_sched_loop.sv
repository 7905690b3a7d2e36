// Loop processor stand-in: retires every event after a random delay
module lfg_tb_sched_loop
  import lfg_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                [NumEngines-1:0]            evt_valid,
    input logic                [NumEngines-1:0][ChanW-1:0] evt_chan,
    input logic                [NumEngines-1:0]            evt_dump,
          lfg_loop_upd_if.loop                             upd
);

  int unsigned max_delay = 60;
  int unsigned cycle;
  logic [ChanW-1:0] queue_chan[$];
  bit queue_dump[$];
  int unsigned queue_due[$];

  always_ff @(posedge clk) begin
    upd.upd_valid <= 1'b0;
    upd.retire_valid <= 1'b0;
    if (!rst_n) begin
      queue_chan.delete();
      queue_dump.delete();
      queue_due.delete();
      cycle <= 0;
      upd.upd <= '0;
      upd.retire_chan <= '0;
    end else begin
      cycle <= cycle + 1;
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (evt_valid[engine]) begin
          queue_chan.push_back(evt_chan[engine]);
          queue_dump.push_back(evt_dump[engine]);
          queue_due.push_back(cycle + 1 + $urandom_range(max_delay));
        end
      end
      if (queue_due.size() > 0 && queue_due[0] <= cycle) begin
        if (queue_dump[0]) begin
          upd.upd_valid <= 1'b1;
          upd.upd.chan <= queue_chan[0];
          upd.upd.words.car_fw <= $urandom;
          upd.upd.words.code_fw <= $urandom_range(32'h4400_0000);
        end
        upd.retire_valid <= 1'b1;
        upd.retire_chan  <= queue_chan[0];
        void'(queue_chan.pop_front());
        void'(queue_dump.pop_front());
        void'(queue_due.pop_front());
      end
    end
  end

endmodule

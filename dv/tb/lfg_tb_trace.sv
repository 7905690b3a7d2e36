// Optional trace of the top level's internal event and loop-update streams,
// for comparing a failing run with the model's own trace (+TRACE=file)
module lfg_tb_trace (
    input logic clk
);
  import lfg_pkg::*;

  int file = 0;

  initial begin
    string path;
    if ($value$plusargs("TRACE=%s", path)) begin
      file = $fopen(path, "w");
    end
  end

  function automatic void event_line(input int engine, input evt_t evt);
    if (evt.kind == EVT_DUMP) begin
      $fwrite(file, "D %0d %0d %0d", evt.chan, evt.p.dump.period, evt.p.dump.partial);
      for (int k = 0; k < NumSums; k++) $fwrite(file, " %0h", evt.p.dump.sums[k]);
      $fwrite(file, "\n");
    end else begin
      $fwrite(file, "L %0d %0d %0h %0h %0d %0d %0h\n", evt.chan, evt.p.latch.core.epoch,
              evt.p.latch.core.car_cycles, evt.p.latch.core.car_phase,
              evt.p.latch.core.code_period, evt.p.latch.core.chip, evt.p.latch.core.code_frac);
    end
  endfunction

  always @(posedge clk) begin
    if (file != 0 && dut.core_rst_n === 1'b1) begin
      if (dut.evt0.valid) event_line(0, dut.evt0.evt);
      if (dut.evt1.valid) event_line(1, dut.evt1.evt);
      if (dut.loop_upd.upd_valid) begin
        $fwrite(file, "U %0d %0h %0h\n", dut.loop_upd.upd.chan, dut.loop_upd.upd.words.car_fw,
                dut.loop_upd.upd.words.code_fw);
      end
    end
  end

endmodule

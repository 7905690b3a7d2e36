// Window generator stand-in for the scheduler testbench
module lfg_tb_sched_codegen
  import lfg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    lfg_chip_if.generator chip
);

  int unsigned max_latency = 30;
  chip_req_t pending[$];
  int unsigned due[$];
  int unsigned cycle;

  // Any fixed function of the request will do, the testbench recomputes it
  function automatic chip_window_t window_of(input chip_req_t req);
    chip_window_t window;
    window = '0;
    window.chips[31:0] = {req.base.period[15:0], 1'b0, req.chan, req.bank, req.advance};
    window.chips[WindowChips-1-:32] = req.base.period ^ 32'h5a5a_a5a5;
    window.wrap = req.advance[0];
    window.wrap_off = req.advance;
    window.next = req.base;
    window.next.period = req.base.period + PeriodW'(req.advance);
    return window;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chip.req_ready <= 1'b0;
      chip.rsp_valid <= 1'b0;
      chip.rsp       <= '0;
      pending.delete();
      due.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      chip.req_ready <= ($urandom_range(3) != 0);
      if (chip.req_valid && chip.req_ready) begin
        pending.push_back(chip.req);
        due.push_back(cycle + 1 + $urandom_range(max_latency - 1));
      end
      chip.rsp_valid <= 1'b0;
      if (due.size() > 0 && due[0] <= cycle) begin
        chip.rsp_valid <= 1'b1;
        chip.rsp       <= window_of(pending[0]);
        void'(pending.pop_front());
        void'(due.pop_front());
      end
    end
  end

endmodule

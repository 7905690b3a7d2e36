// Cycle watchdog: ends the run as failed once the limit is reached
module lfg_tb_watchdog (
    input logic clk
);

  longint unsigned limit = 64'd50_000_000;
  longint unsigned cycles = 0;

  initial begin
    void'($value$plusargs("MAX_CYCLES=%d", limit));
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles == limit) begin
      $display("TEST FAILED: watchdog, no finish within %0d core cycles", limit);
      $fatal(1, "watchdog expired");
    end
  end

endmodule

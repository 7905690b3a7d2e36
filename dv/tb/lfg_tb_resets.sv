// Reset drivers of the core and sample domains, each usable alone
module lfg_tb_resets (
    input  logic clk,
    input  logic smp_clk,
    output logic rst_n,
    output logic smp_rst_n
);

  int unsigned core_resets = 0;
  int unsigned sample_resets = 0;

  initial begin
    rst_n = 1'b0;
    smp_rst_n = 1'b0;
  end

  // Both domains together, as at power-up
  task automatic power_up(input int unsigned core_cycles = 100, input int unsigned smp_cycles = 8);
    fork
      begin
        repeat (smp_cycles) @(posedge smp_clk);
        smp_rst_n <= 1'b1;
      end
      begin
        repeat (core_cycles) @(posedge clk);
        rst_n <= 1'b1;
      end
    join
  endtask

  // Core domain alone; returns on the edge at which the raw reset is released
  task automatic core_reset(input int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    core_resets++;
  endtask

  // Core domain alone, from the caller's own time step, so that a caller woken
  // by a clock edge places the reset right after that edge
  task automatic core_reset_now(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    core_resets++;
  endtask

  // Sample domain alone
  task automatic sample_reset(input int unsigned cycles);
    @(posedge smp_clk);
    smp_rst_n <= 1'b0;
    repeat (cycles) @(posedge smp_clk);
    smp_rst_n <= 1'b1;
    sample_resets++;
  endtask

endmodule

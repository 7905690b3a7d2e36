// Self-test of the RAM wrappers in flop and macro form
module lfg_common_ram_tb;

  localparam int Agents = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Agents-1:0] done;
  int errors[Agents];

  always #1.111 clk = ~clk;

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Flops
  lfg_common_ram_sp_agent #(
      .DEPTH     (64),
      .WIDTH     (32),
      .WRITE_MASK(1'b1)
  ) u_sp_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  lfg_common_ram_sp_agent #(
      .DEPTH     (96),
      .WIDTH     (40),
      .WRITE_MASK(1'b0)
  ) u_sp_flops_odd (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  lfg_common_ram_2p_agent #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_2p_flops (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // Macros, in depth and in width, with and without the merged write
  lfg_common_ram_sp_agent #(
      .DEPTH     (1280),
      .WIDTH     (128),
      .WRITE_MASK(1'b1)
  ) u_sp_sample_ring (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3])
  );

  lfg_common_ram_sp_agent #(
      .DEPTH     (192),
      .WIDTH     (900),
      .WRITE_MASK(1'b1)
  ) u_sp_wide_bank (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4])
  );

  lfg_common_ram_sp_agent #(
      .DEPTH     (96),
      .WIDTH     (600),
      .WRITE_MASK(1'b0)
  ) u_sp_state (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[5]),
      .errors(errors[5])
  );

  lfg_common_ram_sp_agent #(
      .DEPTH     (8184),
      .WIDTH     (6),
      .WRITE_MASK(1'b1)
  ) u_sp_deep (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[6]),
      .errors(errors[6])
  );

  lfg_common_ram_2p_agent #(
      .DEPTH(96),
      .WIDTH(64)
  ) u_2p_loop_words (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  lfg_common_ram_2p_agent #(
      .DEPTH(200),
      .WIDTH(100)
  ) u_2p_tiled (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  // Shallower than the macro, so the top macro address bits are unused
  lfg_common_ram_sp_agent #(
      .DEPTH     (16),
      .WIDTH     (300),
      .WRITE_MASK(1'b1)
  ) u_sp_shallow (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[9]),
      .errors(errors[9])
  );

  lfg_common_ram_2p_agent #(
      .DEPTH(16),
      .WIDTH(300)
  ) u_2p_shallow (
      .clk   (clk),
      .done  (done[10]),
      .errors(errors[10])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d mismatches", total);
    end
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "TEST FAILED: time-out");
  end

endmodule

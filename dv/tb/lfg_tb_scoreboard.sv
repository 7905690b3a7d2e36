// Failure count and the closing PASS or FAIL line of a top-level test
module lfg_tb_scoreboard (
    input logic clk
);

  int unsigned failures = 0;

  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  function automatic void note(input string message);
    $display("[%0t] %s", $time, message);
  endfunction

  task automatic finish();
    int unsigned total;
    total = failures + apb.failures + obs_ring.failures + obs_check.mismatches + axi_check.failures;
    $display("summary: %0d APB accesses, %0d units checked", apb.accesses, obs_check.checked);
    $display("summary: %0d script, %0d APB, %0d ring failures, %0d record mismatches", failures,
             apb.failures, obs_ring.failures, obs_check.mismatches);
    $display("summary: %0d AXI rule failures, %0d handshakes, %0d resets met on the bus",
             axi_check.failures, axi_check.handshakes, axi_check.resets_seen);
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d failures", total);
    end
  endtask

endmodule

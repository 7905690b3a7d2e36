// Self-test of lfg_hs_sync with random clocks, traffic and resets
//
// Every word the source accepts is queued and must arrive once, in order and
// unchanged. A word in flight when a reset is released may have been dropped,
// so the queue is emptied then.
module lfg_common_hs_sync_tb;

  localparam int Width = 48;
  localparam int ResetEvents = 16;
  localparam real SamplePeriod = 24.438;
  localparam real CorePeriod = 2.222;

  logic             src_clk = 1'b0;
  logic             dst_clk = 1'b0;
  logic             src_raw_rst_n = 1'b0;
  logic             dst_raw_rst_n = 1'b0;
  logic             src_rst_n;
  logic             dst_rst_n;
  logic             src_valid = 1'b0;
  logic             src_ready;
  logic [Width-1:0] src_data = '0;
  logic             dst_valid;
  logic [Width-1:0] dst_data;

  real              src_period;
  real              dst_period;
  real              slow_period;
  logic [Width-1:0] queue                  [$];
  int               errors = 0;
  int               sent = 0;
  int               delivered = 0;
  int               dropped = 0;
  int               src_resets = 0;
  int               dst_resets = 0;
  int               first_cycle_offers = 0;
  int               since_release = 0;
  bit               started = 1'b0;
  bit               traffic = 1'b1;

  lfg_rst_sync u_src_rst_sync (
      .clk      (src_clk),
      .raw_rst_n(src_raw_rst_n),
      .rst_n    (src_rst_n)
  );

  lfg_rst_sync u_dst_rst_sync (
      .clk      (dst_clk),
      .raw_rst_n(dst_raw_rst_n),
      .rst_n    (dst_rst_n)
  );

  lfg_hs_sync #(
      .WIDTH(Width)
  ) u_hs_sync (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  function automatic real random_period();
    return 2.0 + $urandom_range(0, 28000) / 1000.0;
  endfunction

  initial begin
    case ($urandom_range(
        0, 3
    ))
      0: begin
        src_period = SamplePeriod;
        dst_period = CorePeriod;
      end
      1: begin
        src_period = CorePeriod;
        dst_period = SamplePeriod;
      end
      default: begin
        src_period = random_period();
        dst_period = random_period();
      end
    endcase
    slow_period = (src_period > dst_period) ? src_period : dst_period;
    $display("source clock %.3f ns, destination clock %.3f ns", src_period, dst_period);
  end

  initial begin
    #($urandom_range(0, 30000) / 1000.0);
    forever #(src_period / 2.0) src_clk = ~src_clk;
  end

  initial begin
    #($urandom_range(0, 30000) / 1000.0);
    forever #(dst_period / 2.0) dst_clk = ~dst_clk;
  end

  // Source traffic, with a word offered in the first cycle after reset
  initial begin
    logic previous_rst_n;
    previous_rst_n = 1'b0;
    forever begin
      @(negedge src_clk);
      src_valid = traffic && ($urandom_range(0, 3) != 0);
      if (src_rst_n === 1'b1 && previous_rst_n !== 1'b1 && traffic) begin
        src_valid = 1'b1;
        first_cycle_offers++;
      end
      previous_rst_n = src_rst_n;
      src_data = {$urandom(), 16'($urandom())};
    end
  end

  // Scoreboard
  always @(posedge src_clk) begin
    if (started && src_valid && src_ready) begin
      queue.push_back(src_data);
      sent++;
    end
  end

  always @(posedge dst_clk) begin
    if (started && dst_valid) begin
      delivered++;
      since_release++;
      if (queue.size() == 0) begin
        errors++;
        $error("delivered %h with nothing sent", dst_data);
      end else begin
        if (dst_data !== queue[0]) begin
          errors++;
          $error("delivered %h, expected %h", dst_data, queue[0]);
        end
        void'(queue.pop_front());
      end
    end
  end

  task automatic hold_reset();
    #(slow_period * $urandom_range(16, 40));
  endtask

  task automatic release_reset(ref logic raw_rst_n);
    raw_rst_n = 1'b1;
    since_release = 0;
    dropped += queue.size();
    queue.delete();
  endtask

  initial begin
    #(30 * 30.0);
    started = 1'b1;
    src_raw_rst_n = 1'b1;
    dst_raw_rst_n = 1'b1;
    for (int event_index = 0; event_index < ResetEvents; event_index++) begin
      #(slow_period * $urandom_range(100, 400) + $urandom_range(0, 3000) / 1000.0);
      case ($urandom_range(
          0, 2
      ))
        0: begin
          src_raw_rst_n = 1'b0;
          src_resets++;
          hold_reset();
          release_reset(src_raw_rst_n);
        end
        1: begin
          dst_raw_rst_n = 1'b0;
          dst_resets++;
          hold_reset();
          release_reset(dst_raw_rst_n);
        end
        default: begin
          src_raw_rst_n = 1'b0;
          dst_raw_rst_n = 1'b0;
          src_resets++;
          dst_resets++;
          hold_reset();
          release_reset(dst_raw_rst_n);
          #(slow_period * $urandom_range(0, 20));
          release_reset(src_raw_rst_n);
        end
      endcase
    end

    #(slow_period * 200);
    traffic = 1'b0;
    #(slow_period * 50);
    if (queue.size() != 0) begin
      errors++;
      $error("%0d words sent were never delivered", queue.size());
    end
    $display(
        "%0d sent, %0d delivered, %0d dropped by resets, %0d source and %0d destination resets",
        sent, delivered, dropped, src_resets, dst_resets);
    $display("%0d words offered in the first cycle after a source reset", first_cycle_offers);
    if (delivered < 200 || src_resets == 0 || dst_resets == 0) begin
      errors++;
      $error("too little traffic or too few resets");
    end
    // A crossing that hangs after a reset delivers nothing more
    if (since_release < 10) begin
      errors++;
      $error("only %0d words delivered after the last reset", since_release);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule

// Self-test of lfg_async_fifo with random clocks, traffic and resets
//
// Each side is reset alone or both together in mid-traffic, and each reset
// is held for 16 to 40 cycles of the slower clock. Every word accepted is
// queued, and a read must return the head of the queue. A reset may drop the
// words still queued, so the queue is emptied when a raw reset is released,
// by which time the read side has stopped reading them.
module lfg_common_async_fifo_tb;

  localparam int Width = 40;
  localparam int Depth = 8;
  localparam int ResetEvents = 24;
  localparam real SamplePeriod = 24.438;
  localparam real CorePeriod = 2.222;

  logic             wr_clk = 1'b0;
  logic             rd_clk = 1'b0;
  logic             wr_raw_rst_n = 1'b0;
  logic             rd_raw_rst_n = 1'b0;
  logic             wr_rst_n;
  logic             rd_rst_n;
  logic             wr_valid = 1'b0;
  logic             wr_ready;
  logic [Width-1:0] wr_data = '0;
  logic             rd_valid;
  logic             rd_ready = 1'b0;
  logic [Width-1:0] rd_data;

  real              wr_period;
  real              rd_period;
  real              slow_period;
  logic [Width-1:0] queue                  [$];
  int               errors = 0;
  int               writes = 0;
  int               reads = 0;
  int               dropped = 0;
  int               first_cycle_writes = 0;
  int               first_cycle_reads = 0;
  int               wr_resets = 0;
  int               rd_resets = 0;
  int               wr_percent;
  int               rd_percent;
  int               since_release = 0;
  bit               started = 1'b0;
  bit               traffic = 1'b1;

  lfg_rst_sync u_wr_rst_sync (
      .clk      (wr_clk),
      .raw_rst_n(wr_raw_rst_n),
      .rst_n    (wr_rst_n)
  );

  lfg_rst_sync u_rd_rst_sync (
      .clk      (rd_clk),
      .raw_rst_n(rd_raw_rst_n),
      .rst_n    (rd_rst_n)
  );

  lfg_async_fifo #(
      .WIDTH(Width),
      .DEPTH(Depth)
  ) u_fifo (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  function automatic real random_period();
    return 2.0 + $urandom_range(0, 28000) / 1000.0;
  endfunction

  // Clock ratio, including both directions between the sample and core clocks
  initial begin
    case ($urandom_range(
        0, 3
    ))
      0: begin
        wr_period = SamplePeriod;
        rd_period = CorePeriod;
      end
      1: begin
        wr_period = CorePeriod;
        rd_period = SamplePeriod;
      end
      default: begin
        wr_period = random_period();
        rd_period = random_period();
      end
    endcase
    slow_period = (wr_period > rd_period) ? wr_period : rd_period;
    wr_percent  = $urandom_range(30, 100);
    rd_percent  = $urandom_range(30, 100);
    $display("write clock %.3f ns, read clock %.3f ns, write load %0d%%, read load %0d%%",
             wr_period, rd_period, wr_percent, rd_percent);
  end

  initial begin
    #($urandom_range(0, 30000) / 1000.0);
    forever #(wr_period / 2.0) wr_clk = ~wr_clk;
  end

  initial begin
    #($urandom_range(0, 30000) / 1000.0);
    forever #(rd_period / 2.0) rd_clk = ~rd_clk;
  end

  // Write traffic, with a write offered in the first cycle after reset
  initial begin
    logic previous_rst_n;
    previous_rst_n = 1'b0;
    forever begin
      @(negedge wr_clk);
      wr_valid = traffic && ($urandom_range(1, 100) <= wr_percent);
      if (wr_rst_n === 1'b1 && previous_rst_n !== 1'b1 && traffic) begin
        wr_valid = 1'b1;
        first_cycle_writes++;
      end
      previous_rst_n = wr_rst_n;
      wr_data = {$urandom(), 8'($urandom())};
    end
  end

  // Read traffic, with a read offered in the first cycle after reset
  initial begin
    logic previous_rst_n;
    previous_rst_n = 1'b0;
    forever begin
      @(negedge rd_clk);
      rd_ready = !traffic || ($urandom_range(1, 100) <= rd_percent);
      if (rd_rst_n === 1'b1 && previous_rst_n !== 1'b1) begin
        rd_ready = 1'b1;
        first_cycle_reads++;
      end
      previous_rst_n = rd_rst_n;
    end
  end

  // Scoreboard
  always @(posedge wr_clk) begin
    if (started && wr_valid && wr_ready) begin
      queue.push_back(wr_data);
      writes++;
    end
  end

  always @(posedge rd_clk) begin
    if (started && rd_valid && rd_ready) begin
      reads++;
      since_release++;
      if (queue.size() == 0) begin
        errors++;
        $error("read %h from an empty FIFO", rd_data);
      end else if (rd_data !== queue[0]) begin
        errors++;
        $error("read %h, expected %h", rd_data, queue[0]);
        void'(queue.pop_front());
      end else begin
        void'(queue.pop_front());
      end
    end
  end

  task automatic release_reset(ref logic raw_rst_n);
    raw_rst_n = 1'b1;
    since_release = 0;
    dropped += queue.size();
    queue.delete();
  endtask

  task automatic hold_reset();
    #(slow_period * $urandom_range(16, 40));
  endtask

  // Resets in mid-traffic
  initial begin
    #(30 * 30.0);
    started = 1'b1;
    wr_raw_rst_n = 1'b1;
    rd_raw_rst_n = 1'b1;
    queue.delete();
    for (int event_index = 0; event_index < ResetEvents; event_index++) begin
      #(slow_period * $urandom_range(60, 400) + $urandom_range(0, 3000) / 1000.0);
      case ($urandom_range(
          0, 2
      ))
        0: begin
          wr_raw_rst_n = 1'b0;
          wr_resets++;
          hold_reset();
          release_reset(wr_raw_rst_n);
        end
        1: begin
          rd_raw_rst_n = 1'b0;
          rd_resets++;
          hold_reset();
          release_reset(rd_raw_rst_n);
        end
        default: begin
          wr_raw_rst_n = 1'b0;
          wr_resets++;
          #(slow_period * $urandom_range(0, 30));
          rd_raw_rst_n = 1'b0;
          rd_resets++;
          hold_reset();
          if ($urandom_range(0, 1) == 1) begin
            release_reset(wr_raw_rst_n);
            hold_reset();
            release_reset(rd_raw_rst_n);
          end else begin
            release_reset(rd_raw_rst_n);
            hold_reset();
            release_reset(wr_raw_rst_n);
          end
        end
      endcase
    end

    // Drain
    #(slow_period * 200);
    traffic = 1'b0;
    #(slow_period * 100);
    if (queue.size() != 0) begin
      errors++;
      $error("%0d words written were never read", queue.size());
    end
    $display("%0d writes, %0d reads, %0d dropped by resets, %0d write and %0d read resets", writes,
             reads, dropped, wr_resets, rd_resets);
    $display("%0d writes and %0d reads offered in the first cycle after a reset",
             first_cycle_writes, first_cycle_reads);
    if (reads < 1000 || wr_resets == 0 || rd_resets == 0) begin
      errors++;
      $error("too little traffic or too few resets");
    end
    // A crossing that hangs after a reset delivers nothing more
    if (since_release < 10) begin
      errors++;
      $error("only %0d words read after the last reset", since_release);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule

// PPS output schedule in the core domain
//
// When the measurement unit fixes the epoch whose index is the next PPS index,
// the target tick is that epoch's tick plus the signed offset, and it waits in
// a send register until the crossing to the sample domain takes it.
module lfg_time_sched
  import lfg_pkg::*;
  import lfg_time_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic               out_en,
    input logic [OffsetW-1:0] offset,
    input logic [ WidthW-1:0] width,
    input logic [ EpochW-1:0] pps_index,
    input logic               disable_pulse,
    input logic               time_lost,
    input logic               smp_up,

    // Fixed epochs
    input logic              fix_valid,
    input logic [EpochW-1:0] fix_index,
    input logic [ TickW-1:0] fix_tick,

    // Crossing to the sample domain
    output logic       sched_valid,
    input  logic       sched_ready,
    output sched_msg_t sched,

    // Report
    output logic             match,
    output logic             target_valid,
    output logic [TickW-1:0] target,
    output logic             queued,
    output logic             late_full
);

  logic                 stage_q;
  logic [   TickLowW:0] low_q;
  logic [TickHighW-1:0] high_q;
  logic                 sign_q;
  logic                 send_valid_q;
  logic [    TickW-1:0] send_target_q;
  logic [   WidthW-1:0] send_width_q;
  logic                 cancel_q;
  logic                 target_valid_q;
  logic                 late_full_q;

  logic                 cancel_now;
  logic                 sent;
  logic                 slot_free;
  logic [TickHighW-1:0] high_sum;

  assign cancel_now = time_lost || disable_pulse;
  assign match = fix_valid && out_en && !cancel_now && (fix_index == pps_index);
  assign sent = sched_valid && sched_ready;
  assign slot_free = !send_valid_q || (sent && !cancel_q);
  assign high_sum = high_q + {TickHighW{sign_q}} + TickHighW'(low_q[TickLowW]);

  // Target, low half then high half
  always_ff @(posedge clk) begin
    if (match) begin
      low_q  <= {1'b0, fix_tick[TickLowW-1:0]} + {1'b0, offset};
      high_q <= fix_tick[TickW-1:TickLowW];
      sign_q <= offset[OffsetW-1];
    end
    if (stage_q && slot_free) begin
      send_target_q <= {high_sum, low_q[TickLowW-1:0]};
      send_width_q  <= width;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q        <= 1'b0;
      send_valid_q   <= 1'b0;
      cancel_q       <= 1'b0;
      target_valid_q <= 1'b0;
      late_full_q    <= 1'b0;
    end else begin
      target_valid_q <= 1'b0;
      late_full_q    <= 1'b0;
      if (sent) begin
        if (cancel_q) begin
          cancel_q <= 1'b0;
        end else begin
          send_valid_q <= 1'b0;
        end
      end
      stage_q <= match;
      if (stage_q) begin
        if (slot_free) begin
          send_valid_q   <= 1'b1;
          target_valid_q <= 1'b1;
        end else begin
          late_full_q <= 1'b1;
        end
      end

      // Time lost or clearing the output enable drops what is here and sends a
      // cancel, which also clears the sample domain. A cancel replaces
      // anything not yet sent.
      if (cancel_now) begin
        stage_q        <= 1'b0;
        send_valid_q   <= 1'b0;
        target_valid_q <= 1'b0;
        late_full_q    <= 1'b0;
        cancel_q       <= 1'b1;
      end else if (!smp_up) begin
        send_valid_q <= 1'b0;
        cancel_q     <= 1'b0;
      end
    end
  end

  assign sched_valid = cancel_q || send_valid_q;
  assign sched = cancel_q ?
      '{cancel: 1'b1, width: '0, target: '0} :
      '{cancel: 1'b0, width: send_width_q, target: send_target_q};

  assign target_valid = target_valid_q;
  assign target = send_target_q;
  assign queued = stage_q || send_valid_q;
  assign late_full = late_full_q;

endmodule

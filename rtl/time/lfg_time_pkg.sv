// Types and constants private to the time unit
package lfg_time_pkg;
  import lfg_pkg::*;

  localparam int unsigned WidthW = 24;
  localparam int unsigned EveryW = 16;
  localparam int unsigned OffsetW = 32;
  localparam int unsigned TickLowW = 32;
  localparam int unsigned TickHighW = TickW - TickLowW;
  localparam logic [WidthW-1:0] WidthReset = 24'd4_092_000;
  localparam logic [EveryW-1:0] EveryReset = 16'd1000;

  // The edge detector sees the input one tick after the edge that first
  // sampled it high
  localparam logic [TickW-1:0] StampLag = TickW'(1);

  // Late causes in PPS_STATUS
  typedef enum logic [1:0] {
    LATE_NONE   = 2'd0,
    LATE_PASSED = 2'd1,
    LATE_FULL   = 2'd2
  } late_cause_e;

  // Core to sample domain: a target or a cancel
  typedef struct packed {
    logic              cancel;
    logic [WidthW-1:0] width;
    logic [TickW-1:0]  target;
  } sched_msg_t;

  // Sample domain to core: input stamp and output events since the last word
  typedef struct packed {
    logic             stamp_valid;
    logic             fired;
    logic             late_passed;
    logic             late_full;
    logic [TickW-1:0] stamp;
  } report_msg_t;

endpackage

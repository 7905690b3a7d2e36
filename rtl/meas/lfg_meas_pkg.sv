// Types and constants private to the measurement unit
package lfg_meas_pkg;
  import lfg_pkg::*;

  // Restore slot words
  localparam int unsigned ImageWords = 11;
  localparam int unsigned ImageIdxW = 4;
  localparam int unsigned ImgTsrcLo = 0;
  localparam int unsigned ImgTsrcHi = 1;
  localparam int unsigned ImgCarPhase = 2;
  localparam int unsigned ImgCarCycles = 3;
  localparam int unsigned ImgChip = 4;
  localparam int unsigned ImgCodeFrac = 5;
  localparam int unsigned ImgPeriod = 6;
  localparam int unsigned ImgSec = 7;
  localparam int unsigned ImgCarFw = 8;
  localparam int unsigned ImgCodeFw = 9;

  typedef logic [ImageWords-1:0][RegW-1:0] image_t;

  // Epoch grid
  localparam int unsigned FracW = 32;
  localparam int unsigned FixedW = TickW + FracW;
  localparam int unsigned PeriodIntW = 26;
  localparam logic [RegW-1:0] PeriodMin = 32'd40_920;
  localparam logic [RegW-1:0] PeriodMax = 32'd40_920_000;
  localparam int unsigned TickHighW = TickW - 32;
  localparam int unsigned WordTickW = 6;
  localparam int unsigned StepW = 16;
  localparam int unsigned StepMax = 20_460;

  // Epoch slots
  localparam int unsigned SlotW = $clog2(EpochSlots);
  localparam int unsigned SlotCountW = SlotW + 1;
  localparam int unsigned RecordW = 2 * AxiDataW;
  localparam int unsigned RecCountW = 8;

  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_OPEN = 2'd1,
    SLOT_DONE = 2'd2,
    SLOT_DROP = 2'd3
  } slot_state_e;

  // Propagation
  localparam int unsigned ElapsedW = 48;
  localparam int unsigned ElapsedMaxW = 40;
  localparam int unsigned MulBW = 32;
  localparam int unsigned ProductW = ElapsedW + MulBW;
  localparam int unsigned AdvanceW = 40;

  typedef enum logic [2:0] {
    CAUSE_NONE  = 3'd0,
    CAUSE_STAMP = 3'd1,
    CAUSE_RANGE = 3'd2,
    CAUSE_SEEK  = 3'd3,
    CAUSE_TIME  = 3'd4
  } seq_cause_e;

  typedef struct packed {
    logic              failed;
    seq_cause_e        cause;
    logic              kind;
    logic [ChanW-1:0]  chan;
    logic [BlockW-1:0] stamp;
    logic [EpochW-1:0] next_epoch;
  } seq_result_t;

endpackage

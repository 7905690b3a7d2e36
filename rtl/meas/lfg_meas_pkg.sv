// Types and constants private to the measurement unit
package lfg_meas_pkg;
  import lfg_pkg::*;

  // Restore slot words
  localparam int unsigned ImageWords = 32;
  localparam int unsigned ImageIdxW = 5;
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
  localparam int unsigned ImgNextEpoch = 10;
  localparam int unsigned ImgFlags = 11;
  localparam int unsigned ImgLoopFirst = 12;
  localparam int unsigned WordsPerBeat = AxiDataW / RegW;
  localparam int unsigned ImageBeats = ImageWords / WordsPerBeat;
  localparam int unsigned ImageBeatW = $clog2(ImageBeats);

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

  // Snapshot records and guard slots
  localparam int unsigned SnapBeats = ImageBeats + 1;
  localparam int unsigned SnapBeatW = $clog2(SnapBeats);
  localparam int unsigned GuardRamDepth = GuardSlots * ImageBeats;
  localparam int unsigned GuardRamAddrW = $clog2(GuardRamDepth);

  typedef enum logic [1:0] {
    SRC_SOFTWARE = 2'd0,
    SRC_GUARD    = 2'd1,
    SRC_HANDOVER = 2'd2
  } snap_source_e;

  typedef struct packed {
    logic [64:0]           rsvd2;
    logic [BlockW-1:0]     block;
    logic                  rsvd1;
    logic [GuardSlotW-1:0] slot;
    logic                  rsvd0;
    logic                  guard_open;
    snap_source_e          source;
    logic                  pending;
    logic [ChanW-1:0]      chan;
    logic                  bank;
    logic [2:0]            state;
    rec_type_e             rtype;
  } snap_header_t;

  // Request queue
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = QueueIdxW + 1;
  localparam int unsigned RollbackDepth = GuardSlots;
  localparam int unsigned RollbackIdxW = $clog2(RollbackDepth);
  localparam int unsigned RollbackCountW = RollbackIdxW + 1;

  typedef enum logic [2:0] {
    REQ_START      = 3'd0,
    REQ_RESTORE    = 3'd1,
    REQ_HANDOVER   = 3'd2,
    REQ_SOFT_SNAP  = 3'd3,
    REQ_GUARD_SNAP = 3'd4,
    REQ_ROLLBACK   = 3'd5
  } req_kind_e;

  typedef struct packed {
    req_kind_e             kind;
    logic [ChanW-1:0]      chan;
    logic [GuardSlotW-1:0] slot;
    logic                  to_ring;
    logic [BlockW-1:0]     block;
    logic                  bank;
  } seq_req_t;

  // Handover start image as taken from the acquisition unit
  typedef struct packed {
    logic [TickW-1:0]     src_tick;
    logic [ChipW-1:0]     chip;
    logic [CodeFracW-1:0] code_frac;
    logic [PeriodW-1:0]   period;
    loop_words_t          words;
  } handover_image_t;

  typedef struct packed {
    logic              failed;
    seq_cause_e        cause;
    logic              kind;
    logic [ChanW-1:0]  chan;
    logic [BlockW-1:0] stamp;
    logic [EpochW-1:0] next_epoch;
  } seq_result_t;

endpackage

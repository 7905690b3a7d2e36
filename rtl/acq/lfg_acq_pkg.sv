// Sizes and types private to the acquisition unit
package lfg_acq_pkg;
  import lfg_pkg::*;

  // Snapshot
  localparam int unsigned BlocksPerMs = 80;
  localparam int unsigned SnapBlocks = BlocksPerMs * AcqSnapshotMs;
  localparam int unsigned SnapEntrySamples = 128;
  localparam int unsigned SnapEntryW = 2 * SnapEntrySamples;
  localparam int unsigned SnapEntries = SnapBlocks * SamplesPerBlock / SnapEntrySamples;
  localparam int unsigned SnapAddrW = $clog2(SnapEntries);
  localparam int unsigned SnapWordsW = $clog2(SnapEntries * 2 + 1);
  localparam int unsigned GroupsPerEntry = SnapEntrySamples / SamplesPerCycle;
  localparam int unsigned GroupsPerMs = 5115;
  localparam int unsigned GroupW = 15;
  localparam int unsigned SnapNumW = 8;

  // Decimated samples
  localparam int unsigned QuantW = 3;
  localparam int unsigned DecPerMsSlow = 2046;
  localparam int unsigned DecPerMsFast = 20460;
  localparam int unsigned DecPerWord = 8;
  localparam int unsigned DecWords = (AcqSnapshotMs * DecPerMsSlow + DecPerWord - 1) / DecPerWord;
  localparam int unsigned DecAddrW = $clog2(DecWords);
  localparam int unsigned DecCountW = 17;
  localparam int unsigned WipeSumW = 7;

  // Code buffer and phases
  localparam int unsigned CodeBufChips = 10240;
  localparam int unsigned CodeBufWordW = 8;
  localparam int unsigned CodeBufWords = CodeBufChips / CodeBufWordW;
  localparam int unsigned CodeBufAddrW = $clog2(CodeBufWords);
  localparam int unsigned HalfChipW = 15;
  localparam logic [HalfChipW-1:0] HalfChipsMax = 15'd20460;

  // Array, drain and store
  localparam int unsigned RowLanes = 8;
  localparam int unsigned LaneRows = AcqLanes / RowLanes;
  localparam int unsigned RowW = $clog2(LaneRows);
  localparam int unsigned LaneW = $clog2(AcqLanes);
  localparam int unsigned LaneAccW = 21;
  localparam int unsigned SatW = 16;
  localparam int unsigned PowerW = 32;
  localparam int unsigned StoreW = RowLanes * PowerW;
  localparam int unsigned ShiftW = 3;
  localparam int unsigned PassW = 8;

  // Search parameters
  localparam int unsigned BinW = 7;
  localparam int unsigned CohW = 3;
  localparam int unsigned NoncohW = 3;
  localparam int unsigned TagW = 16;
  localparam int unsigned NoiseSumW = 56;
  localparam int unsigned CellCountW = 22;
  localparam int unsigned CycleCountW = 32;
  localparam int unsigned CauseW = 3;

  localparam logic [CauseW-1:0] CauseRange = 3'd1;
  localparam logic [CauseW-1:0] CauseFill = 3'd2;

  // Search settings latched by the start command
  typedef struct packed {
    logic                 band;
    sig_mode_e            mode;
    logic [ChanW-1:0]     chan;
    logic                 active;
    logic [FreqW-1:0]     centre;
    logic [FreqW-1:0]     step;
    logic [BinW-1:0]      bin_count;
    logic [HalfChipW-1:0] first;
    logic [HalfChipW-1:0] count;
    logic [CohW-1:0]      coh;
    logic [NoncohW-1:0]   noncoh;
    logic [ShiftW-1:0]    shift;
    logic [TagW-1:0]      tag;
  } search_cfg_t;

  // Quantities derived once the code length is known
  typedef struct packed {
    logic [HalfChipW-1:0] two_len;
    logic [FreqW-1:0]     first_word;
    logic [PassW-1:0]     passes;
    logic [DecCountW-1:0] interval;
    logic [DecCountW-1:0] samples;
    logic [GroupW-1:0]    groups;
    logic                 fast;
    logic                 boc;
  } search_plan_t;

  typedef struct packed {
    logic [PowerW-1:0]    power;
    logic [HalfChipW-1:0] index;
    logic [HalfChipW-1:0] phase;
    logic [7:0]           bin;
    logic [FreqW-1:0]     word;
  } peak_t;

  localparam int unsigned NumPeaks = 3;

  // Result record, beat 1 in the upper half
  typedef struct packed {
    logic [15:0]         rsvd1;
    logic [SnapNumW-1:0] snap_num;
    logic [7:0]          bin3;
    logic [15:0]         phase3;
    logic [7:0]          bin2;
    logic [15:0]         phase2;
    logic [7:0]          bin1;
    logic [15:0]         phase1;
    logic [PowerW-1:0]   power3;
    logic [PowerW-1:0]   power2;
    logic [PowerW-1:0]   power1;
    logic [PowerW-1:0]   noise;
    logic [TagW-1:0]     tag;
    logic [8:0]          rsvd0;
    logic [1:0]          peaks;
    logic                band;
    logic [3:0]          rtype;
  } acq_record_t;

  // Operation broadcast to the lane rows
  typedef struct packed {
    logic              acc_en;
    logic              first;
    logic [QuantW-1:0] sample_i;
    logic [QuantW-1:0] sample_q;
    logic              shift_en;
    logic              code_in;
    logic              drain_en;
    logic              drain_first;
    logic              drain_final;
  } lane_op_t;

  typedef logic signed [LaneAccW-1:0] lane_acc_t;

endpackage

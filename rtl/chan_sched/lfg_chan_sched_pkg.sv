// Channel scheduler types, register offsets and limits
package lfg_chan_sched_pkg;
  import lfg_pkg::*;

  typedef enum logic [2:0] {
    CHAN_IDLE     = 3'd0,
    CHAN_STARTING = 3'd1,
    CHAN_TRACKING = 3'd2,
    CHAN_HALTED   = 3'd3
  } chan_state_e;

  // Why a stamped block is held
  typedef enum logic [1:0] {
    HOLD_START    = 2'd0,
    HOLD_RESTORE  = 2'd1,
    HOLD_SNAPSHOT = 2'd2,
    HOLD_COMMIT   = 2'd3
  } hold_kind_e;

  // The lag is kept signed so that a started channel can sit at -1 until its
  // first block begins.
  localparam int unsigned LagSW = LagW + 1;
  localparam int unsigned HoldDistW = LagW;
  localparam int unsigned EvtCountW = 3;
  localparam int unsigned EventsW = 2;
  localparam int unsigned CounterW = 32;

  // Configuration held in two banks per channel
  typedef struct packed {
    logic [SpacingW-1:0] spacing;
    sig_mode_e           mode;
    logic                engine;
    logic                band;
  } chan_cfg_t;

  localparam logic [SpacingW-1:0] SpacingReset = 16'd16384;
  localparam chan_cfg_t CfgReset = '{
      spacing: SpacingReset,
      mode: SIG_BPSK1,
      engine: 1'b0,
      band: 1'b0
  };
  localparam logic [1:0] SigModeIllegal = 2'd3;

  // Channel window offsets
  localparam logic [7:0] OffCmd = 8'h00;
  localparam logic [7:0] OffStatus = 8'h04;
  localparam logic [7:0] OffStampLo = 8'h08;
  localparam logic [7:0] OffStampHi = 8'h0c;
  localparam logic [7:0] OffCfg = 8'h10;
  localparam logic [7:0] OffSpacing = 8'h14;
  localparam logic [7:0] OffLag = 8'h18;
  localparam logic [7:0] OffNextEpoch = 8'h1c;

  // Global page offsets
  localparam logic [7:0] OffCycles = 8'h00;
  localparam logic [7:0] OffBusy0 = 8'h04;
  localparam logic [7:0] OffBusy1 = 8'h08;
  localparam logic [7:0] OffBursts0 = 8'h0c;
  localparam logic [7:0] OffBursts1 = 8'h10;
  localparam logic [7:0] OffMaxLag = 8'h14;
  localparam logic [7:0] OffCtrl = 8'h18;

  // Address decode
  localparam logic [3:0] ChanWindowPage = 4'h1;
  localparam logic [11:0] GlobalPage = 12'h010;

  // CMD bits
  localparam int unsigned CmdStop = 0;
  localparam int unsigned CmdCommit = 1;
  localparam int unsigned CmdGuarded = 2;

  // CTRL bits
  localparam int unsigned CtrlClearCounters = 0;
  localparam int unsigned CtrlClearMaxLag = 1;

  // STATUS layout
  localparam int unsigned StatusBankBit = 3;
  localparam int unsigned StatusEngineBit = 4;
  localparam int unsigned StatusPendingBit = 5;
  localparam int unsigned StatusGuardBit = 6;
  localparam int unsigned StatusCauseLsb = 8;

  // Sticky causes, bit i of the cause field is STATUS bit 8 + i
  localparam int unsigned CauseW = 8;
  localparam int unsigned CauseOverrun = 0;
  localparam int unsigned CauseTimeLost = 1;
  localparam int unsigned CauseBandLost = 2;
  localparam int unsigned CauseCommitLsb = 3;
  localparam int unsigned CommitCauses = 4;
  localparam int unsigned CauseLockLost = 7;

  // Halt causes as the commit result reports them
  localparam logic [2:0] HaltStop = 3'd1;
  localparam logic [2:0] HaltOverrun = 3'd2;
  localparam logic [2:0] HaltTimeLost = 3'd3;
  localparam logic [2:0] HaltBandLost = 3'd4;

  localparam int unsigned ChanSpan = 1 << ChanW;

  // Lowest set bit of a channel vector, or zero for none, as a tree of
  // pairwise selects so that its depth grows with ChanW only
  function automatic logic [ChanW-1:0] lowest_set(input logic [ChanSpan-1:0] vector);
    logic [ChanSpan-1:0]            found;
    logic [ChanSpan-1:0][ChanW-1:0] index;
    for (int node = 0; node < ChanSpan; node++) begin
      found[node] = vector[node];
      index[node] = ChanW'(node);
    end
    for (int level = 0; level < ChanW; level++) begin
      for (int node = 0; node < (ChanSpan >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1];
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return found[0] ? index[0] : '0;
  endfunction

endpackage

// Shared sizes, field widths and record types of Llanfyllin-GNSS.
package lfg_pkg;

  // Build size
`ifdef LFG_REDUCED
  localparam int unsigned NumChannels = 16;
  localparam int unsigned AcqLanes = 128;
  localparam int unsigned AcqSnapshotMs = 1;
`else
  localparam int unsigned NumChannels = 96;
  localparam int unsigned AcqLanes = 1024;
  localparam int unsigned AcqSnapshotMs = 4;
`endif
  localparam int unsigned NumBands = 2;
  localparam int unsigned NumEngines = 2;
  localparam int unsigned ChanW = 7;
  localparam int unsigned ChanIdxW = $clog2(NumChannels);

  // Time base
  localparam int unsigned TickW = 48;
  localparam int unsigned SamplesPerWord = 64;
  localparam int unsigned SignWordW = 2 * SamplesPerWord;
  localparam int unsigned WordW = 2 * SignWordW;
  localparam int unsigned WordsPerBlock = 8;
  localparam int unsigned WordInBlockW = 3;
  localparam int unsigned SamplesPerBlock = 512;
  localparam int unsigned SampleInBlockW = 9;
  localparam int unsigned BlockW = TickW - SampleInBlockW;
  localparam int unsigned RingBlocks = 160;
  localparam int unsigned RingWords = RingBlocks * WordsPerBlock;
  localparam int unsigned RingAddrW = 11;
  localparam int unsigned RingSlotW = 8;
  localparam int unsigned LagW = 8;
  localparam int unsigned LagOverrun = 158;
  localparam int unsigned SamplesPerCycle = 8;
  localparam int unsigned GroupsPerBurst = SamplesPerBlock / SamplesPerCycle;
  localparam int unsigned SampleFifoDepth = 8;
  localparam int unsigned SampleFifoW = WordW + TickW;

  // Carrier and code numerics
  localparam int unsigned PhaseW = 32;
  localparam int unsigned CycleW = 32;
  localparam int unsigned FreqW = 32;
  localparam int unsigned CodeFracW = 32;
  localparam int unsigned ChipW = 14;
  localparam int unsigned PeriodW = 32;
  localparam int unsigned SecIdxW = 7;
  localparam int unsigned SecLenMax = 100;
  localparam int unsigned SecRegW = 128;
  localparam int unsigned LfsrW = 14;
  localparam int unsigned CodeLenMin = 1023;
  localparam int unsigned CodeLenMax = 10230;
  localparam int unsigned WindowChips = 160;
  localparam int unsigned WindowLead = 2;
  localparam int unsigned WinOffW = 8;
  localparam logic [FreqW-1:0] CodeWordMax = 32'h4400_0000;
  localparam int unsigned SpacingW = 16;
  localparam logic [SpacingW-1:0] SpacingMin = 16'd3277;
  localparam logic [SpacingW-1:0] SpacingMax = 16'd32768;
  localparam int unsigned AccW = 24;
  localparam int unsigned NumTaps = 5;
  localparam int unsigned NumSums = 2 * NumTaps;
  localparam int unsigned WipeIdxW = 3;
  localparam int unsigned CodeRamWords = 1024;
  localparam int unsigned CodeRamW = 256;
  localparam int unsigned CodeRamAddrW = 10;

  // Measurements
  localparam int unsigned EpochW = 32;
  localparam int unsigned EpochSlots = 8;
  localparam int unsigned OpenEpochs = 4;
  localparam int unsigned Cn0W = 16;
  localparam int unsigned PscaleW = 2;
  localparam int unsigned LockW = 4;
  localparam int unsigned SlipW = 16;

  // Snapshots, restores and guarded commits
  localparam int unsigned GuardSlots = 8;
  localparam int unsigned GuardSlotW = 3;
  localparam int unsigned LoopImageWords = 20;
  localparam int unsigned LoopImageW = LoopImageWords * 32;
  localparam int unsigned IntegLenW = 5;

  // Buses
  localparam int unsigned ApbAddrW = 20;
  localparam int unsigned RegW = 32;
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned NumRings = 3;
  localparam int unsigned UnitBeatsW = 10;
  localparam int unsigned NumIrqClasses = 6;

  typedef enum logic [1:0] {
    SIG_BPSK1  = 2'd0,
    SIG_BOC11  = 2'd1,
    SIG_BPSK10 = 2'd2
  } sig_mode_e;

  typedef enum logic {
    COMP_DATA  = 1'b0,
    COMP_PILOT = 1'b1
  } comp_e;

  // Accumulator index is 2 * tap + (0 for I, 1 for Q)
  typedef enum logic [2:0] {
    TAP_VE = 3'd0,
    TAP_E  = 3'd1,
    TAP_P  = 3'd2,
    TAP_L  = 3'd3,
    TAP_VL = 3'd4
  } tap_e;

  typedef enum logic [1:0] {
    RING_OBS  = 2'd0,
    RING_SNAP = 2'd1,
    RING_ACQ  = 2'd2
  } ring_e;

  typedef enum logic [2:0] {
    IRQ_EPOCH    = 3'd0,
    IRQ_SNAPSHOT = 3'd1,
    IRQ_ACQ      = 3'd2,
    IRQ_CHANNEL  = 3'd3,
    IRQ_TIME     = 3'd4,
    IRQ_ERROR    = 3'd5
  } irq_class_e;

  typedef enum logic [3:0] {
    REC_OBS    = 4'h1,
    REC_SNAP   = 4'h2,
    REC_ACQ    = 4'h3,
    REC_HEADER = 4'h8
  } rec_type_e;

  typedef enum logic {
    EVT_DUMP  = 1'b0,
    EVT_LATCH = 1'b1
  } evt_kind_e;

  typedef enum logic [1:0] {
    STAMP_START    = 2'd0,
    STAMP_RESTORE  = 2'd1,
    STAMP_SNAPSHOT = 2'd2,
    STAMP_COMMIT   = 2'd3
  } stamp_kind_e;

  // Code state at the chip window base
  typedef struct packed {
    logic [PeriodW-1:0] period;
    logic [ChipW-1:0]   chip;
    logic [SecIdxW-1:0] sec;
    logic [LfsrW-1:0]   lfsr_a;
    logic [LfsrW-1:0]   lfsr_b;
    logic [ChipW-1:0]   count_a;
    logic [ChipW-1:0]   count_b;
  } code_state_t;

  // Bank switch of an armed commit. It applies to a window whose base lies in
  // the period before the target period.
  typedef struct packed {
    logic               valid;
    logic               bank;
    logic [PeriodW-1:0] period;
    logic [SecIdxW-1:0] sec;
  } bank_switch_t;

  typedef enum logic [1:0] {
    RATE_SAME = 2'd0,
    RATE_UP   = 2'd1,
    RATE_DOWN = 2'd2
  } rate_change_e;

  typedef struct packed {
    logic [ChanW-1:0]     chan;
    logic                 bank;
    code_state_t          base;
    logic [WinOffW-1:0]   advance;
    bank_switch_t         sw;
    rate_change_e         sw_rate;
    logic [CodeFracW-1:0] code_frac;
    logic [FreqW-1:0]     code_fw;
    logic [FreqW-1:0]     sw_code_fw;
  } chip_req_t;

  // With switched set, chips from wrap_off on come from the new bank, and the
  // two boundary chips serve taps that reach across the switch. A chip-rate
  // change moves the base by an advance that the generator works out from
  // the two code words, and the response gives the advance it used and the
  // first sample whose prompt reaches the switch (512 when none does or the
  // rate stays).
  typedef struct packed {
    logic [WindowChips-1:0]  chips;
    logic                    wrap;
    logic [WinOffW-1:0]      wrap_off;
    code_state_t             next;
    logic                    switched;
    logic                    old_next;
    logic                    new_prev;
    logic [WinOffW-1:0]      advance;
    logic [SampleInBlockW:0] sw_sample;
  } chip_window_t;

  // Engine-owned part of the channel context
  typedef struct packed {
    logic [CycleW-1:0]            car_cycles;
    logic [PhaseW-1:0]            car_phase;
    logic [CodeFracW-1:0]         code_frac;
    code_state_t                  code;
    logic [NumSums-1:0][AccW-1:0] acc;
    logic [EpochW-1:0]            next_epoch;
    logic                         partial;
  } eng_state_t;

  // Loop-owned part of the channel context
  typedef struct packed {
    logic [FreqW-1:0] car_fw;
    logic [FreqW-1:0] code_fw;
  } loop_words_t;

  typedef struct packed {
    logic [ChanW-1:0]          chan;
    logic                      bank;
    logic [BlockW-1:0]         block;
    eng_state_t                st;
    loop_words_t               words;
    logic [SpacingW-1:0]       spacing;
    logic                      boc;
    logic                      latch;
    logic [SampleInBlockW-1:0] latch_off;
    chip_window_t              window;
    bank_switch_t              sw;
    logic [SpacingW-1:0]       sw_spacing;
    logic                      sw_boc;
    logic [FreqW-1:0]          sw_code_fw;
    rate_change_e              sw_rate;
    logic                      two_bit;
  } burst_desc_t;

  typedef logic [WordsPerBlock-1:0][WordW-1:0] burst_samples_t;

  typedef struct packed {
    logic [ChanW-1:0] chan;
    eng_state_t       st;
    logic [1:0]       events;
    logic             sw_dump;
  } burst_wb_t;

  typedef struct packed {
    logic                         sw;
    rate_change_e                 rate;
    logic [PeriodW-1:0]           period;
    logic                         partial;
    logic [NumSums-1:0][AccW-1:0] sums;
    logic                         two_bit;
  } dump_evt_t;

  localparam int unsigned DumpEvtW = $bits(dump_evt_t);

  typedef struct packed {
    logic [EpochW-1:0]    epoch;
    logic [CycleW-1:0]    car_cycles;
    logic [PhaseW-1:0]    car_phase;
    logic [PeriodW-1:0]   code_period;
    logic [ChipW-1:0]     chip;
    logic [CodeFracW-1:0] code_frac;
    logic [FreqW-1:0]     car_fw;
    logic [FreqW-1:0]     code_fw;
  } latch_core_t;

  localparam int unsigned LatchPadW = DumpEvtW - $bits(latch_core_t);

  typedef struct packed {
    logic [LatchPadW-1:0] pad;
    latch_core_t          core;
  } latch_evt_t;

  typedef union packed {
    dump_evt_t  dump;
    latch_evt_t latch;
  } evt_payload_u;

  typedef struct packed {
    evt_kind_e        kind;
    logic [ChanW-1:0] chan;
    logic             bank;
    evt_payload_u     p;
  } evt_t;

  typedef struct packed {
    logic [ChanW-1:0] chan;
    loop_words_t      words;
  } loop_upd_t;

  // Channel control fields as a context read sees them
  typedef struct packed {
    logic [1:0] state;
    logic       bank;
    logic       pending;
    logic       guard_open;
  } chan_status_t;

  typedef enum logic [1:0] {
    RSEQ_GUARD_SNAP = 2'd0,
    RSEQ_SOFT_SNAP  = 2'd1,
    RSEQ_ROLLBACK   = 2'd2
  } rseq_kind_e;

  // Loop processor state of one channel without its coherent sums, as
  // snapshots carry it
  typedef logic [LoopImageW-1:0] loop_image_t;

  // Latch record on its way to the measurement unit
  typedef struct packed {
    logic [ChanW-1:0]       chan;
    latch_core_t            core;
    logic signed [AccW-1:0] prompt_i;
    logic signed [AccW-1:0] prompt_q;
    logic [PscaleW-1:0]     pscale;
    logic [Cn0W-1:0]        cn0;
    logic [LockW-1:0]       lock;
    logic [SlipW-1:0]       slips;
  } obs_t;

  // Observable record as written to memory, two beats
  typedef struct packed {
    logic [CycleW-1:0]    car_cycles;
    logic [PhaseW-1:0]    car_phase;
    logic [CodeFracW-1:0] code_frac;
    logic [PscaleW-1:0]   pscale;
    logic [ChipW-1:0]     chip;
    logic                 rsvd0;
    logic [ChanW-1:0]     chan;
    logic [LockW-1:0]     lock;
    rec_type_e            rtype;
  } obs_beat0_t;

  typedef struct packed {
    logic [Cn0W-1:0]        cn0;
    logic signed [AccW-1:0] prompt_q;
    logic signed [AccW-1:0] prompt_i;
    logic [FreqW-1:0]       car_fw;
    logic [SlipW-1:0]       slips;
    logic [15:0]            code_period;
  } obs_beat1_t;

  typedef struct packed {
    logic [31:0]       drops;
    logic [EpochW-1:0] epoch;
    logic [TickW-1:0]  tick;
    logic [3:0]        rsvd;
    logic [7:0]        count;
    rec_type_e         rtype;
  } hdr_beat0_t;

  // Epoch table entry published to the scheduler
  typedef struct packed {
    logic              valid;
    logic [EpochW-1:0] index;
    logic [TickW-1:0]  tick;
  } epoch_entry_t;

  // Tick arithmetic is modulo 2^48; order is the sign of the difference
  function automatic logic tick_before(input logic [TickW-1:0] a, input logic [TickW-1:0] b);
    logic [TickW-1:0] diff;
    diff = a - b;
    return diff[TickW-1];
  endfunction

endpackage

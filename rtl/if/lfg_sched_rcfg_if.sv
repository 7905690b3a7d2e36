// Commit bookkeeping between the scheduler and the reconfiguration unit
interface lfg_sched_rcfg_if;
  import lfg_pkg::*;

  // Acceptance
  logic                               accept_valid;
  logic        [      ChanW-1:0]      accept_chan;
  logic                               accept_guarded;
  logic        [     BlockW-1:0]      accept_block;
  logic        [NumChannels-1:0]      refuse_commit;
  logic        [NumChannels-1:0]      refuse_restore;
  logic                               slot_free;
  logic        [NumChannels-1:0]      pending;
  logic        [NumChannels-1:0]      guard_open;

  // Arming
  logic        [NumChannels-1:0]      commit_parked;
  logic                               ctx_req;
  logic        [      ChanW-1:0]      ctx_chan;
  logic                               ctx_valid;
  code_state_t                        ctx_code;
  logic        [  CodeFracW-1:0]      ctx_code_frac;
  logic        [      FreqW-1:0]      ctx_code_fw;
  logic                               arm_valid;
  logic        [      ChanW-1:0]      arm_chan;
  logic        [    PeriodW-1:0]      arm_period;
  logic        [    SecIdxW-1:0]      arm_sec;

  // Switch and completion
  logic        [NumChannels-1:0]      armed;
  logic        [NumChannels-1:0]      switched;
  logic        [NumChannels-1:0]      rate_change;
  logic        [NumChannels-1:0]      complete;
  logic                               flip_copy;

  // Rollback hold and flip back
  logic                               rb_hold_valid;
  logic        [      ChanW-1:0]      rb_hold_chan;
  logic                               rb_block_valid;
  logic        [      ChanW-1:0]      rb_block_chan;
  logic        [     BlockW-1:0]      rb_block;
  logic                               rb_release_valid;
  logic        [      ChanW-1:0]      rb_release_chan;

  // Halts, retires and reports
  logic        [NumChannels-1:0]      halt;
  logic        [NumChannels-1:0][2:0] halt_cause;
  logic        [NumChannels-1:0]      halt_keep;
  logic        [NumChannels-1:0]      halt_end;
  logic                               retire_valid;
  logic        [      ChanW-1:0]      retire_chan;
  logic        [NumChannels-1:0][3:0] cause_set;

  modport sched(
      output accept_valid,
      output accept_chan,
      output accept_guarded,
      output accept_block,
      input refuse_commit,
      input refuse_restore,
      input slot_free,
      input pending,
      input guard_open,
      output commit_parked,
      input ctx_req,
      input ctx_chan,
      output ctx_valid,
      output ctx_code,
      output ctx_code_frac,
      output ctx_code_fw,
      input arm_valid,
      input arm_chan,
      input arm_period,
      input arm_sec,
      input armed,
      output switched,
      output rate_change,
      output complete,
      output flip_copy,
      input rb_hold_valid,
      input rb_hold_chan,
      output rb_block_valid,
      output rb_block_chan,
      output rb_block,
      input rb_release_valid,
      input rb_release_chan,
      output halt,
      output halt_cause,
      output halt_keep,
      output halt_end,
      output retire_valid,
      output retire_chan,
      input cause_set
  );
  modport rcfg(
      input accept_valid,
      input accept_chan,
      input accept_guarded,
      input accept_block,
      output refuse_commit,
      output refuse_restore,
      output slot_free,
      output pending,
      output guard_open,
      input commit_parked,
      output ctx_req,
      output ctx_chan,
      input ctx_valid,
      input ctx_code,
      input ctx_code_frac,
      input ctx_code_fw,
      output arm_valid,
      output arm_chan,
      output arm_period,
      output arm_sec,
      output armed,
      input switched,
      input rate_change,
      input complete,
      input flip_copy,
      output rb_hold_valid,
      output rb_hold_chan,
      input rb_block_valid,
      input rb_block_chan,
      input rb_block,
      output rb_release_valid,
      output rb_release_chan,
      input halt,
      input halt_cause,
      input halt_keep,
      input halt_end,
      input retire_valid,
      input retire_chan,
      output cause_set
  );
endinterface

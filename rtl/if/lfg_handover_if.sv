// Start of a channel from an acquisition peak, to the measurement sequencer
interface lfg_handover_if;
  import lfg_pkg::*;

  logic                        req;
  logic        [    ChanW-1:0] chan;
  logic        [    TickW-1:0] src_tick;
  logic        [    ChipW-1:0] chip;
  logic        [CodeFracW-1:0] code_frac;
  logic        [  PeriodW-1:0] period;
  loop_words_t                 words;
  logic                        ack;
  logic                        done;
  logic                        err;
  logic        [          2:0] cause;

  modport acq(
      output req,
      output chan,
      output src_tick,
      output chip,
      output code_frac,
      output period,
      output words,
      input ack,
      input done,
      input err,
      input cause
  );
  modport seq(
      input req,
      input chan,
      input src_tick,
      input chip,
      input code_frac,
      input period,
      input words,
      output ack,
      output done,
      output err,
      output cause
  );
endinterface

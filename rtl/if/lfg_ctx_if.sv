// Stamping, context read and context write between the sequencer and the scheduler
interface lfg_ctx_if;
  import lfg_pkg::*;

  logic                      stamp_req;
  stamp_kind_e               stamp_kind;
  logic         [ ChanW-1:0] stamp_chan;
  logic                      stamp_ack;
  logic                      stamp_err;
  logic         [BlockW-1:0] stamp_block;

  logic                      rd_req;
  logic         [ ChanW-1:0] rd_chan;
  logic                      rd_valid;
  eng_state_t                rd_state;
  loop_words_t               rd_words;
  chan_status_t              rd_status;

  logic                      wr_req;
  logic         [ ChanW-1:0] wr_chan;
  logic                      wr_start;
  eng_state_t                wr_state;
  loop_words_t               wr_words;
  logic                      wr_ack;

  logic                      release_req;
  logic         [ ChanW-1:0] release_chan;

  modport seq(
      output stamp_req,
      output stamp_kind,
      output stamp_chan,
      input stamp_ack,
      input stamp_err,
      input stamp_block,
      output rd_req,
      output rd_chan,
      input rd_valid,
      input rd_state,
      input rd_words,
      input rd_status,
      output wr_req,
      output wr_chan,
      output wr_start,
      output wr_state,
      output wr_words,
      input wr_ack,
      output release_req,
      output release_chan
  );
  modport sched(
      input stamp_req,
      input stamp_kind,
      input stamp_chan,
      output stamp_ack,
      output stamp_err,
      output stamp_block,
      input rd_req,
      input rd_chan,
      output rd_valid,
      output rd_state,
      output rd_words,
      output rd_status,
      input wr_req,
      input wr_chan,
      input wr_start,
      input wr_state,
      input wr_words,
      output wr_ack,
      input release_req,
      input release_chan
  );
endinterface

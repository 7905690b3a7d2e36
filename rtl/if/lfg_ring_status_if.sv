// Ring writer progress and time-base faults
interface lfg_ring_status_if;
  import lfg_pkg::*;

  logic                 time_valid;
  logic                 word_done;
  logic                 blk_done;
  logic [   BlockW-1:0] blk_num;
  logic [RingSlotW-1:0] blk_slot;
  logic [    TickW-1:0] wr_tick;
  logic                 time_lost;
  logic [ NumBands-1:0] band_lost;

  modport src(
      output time_valid,
      output word_done,
      output blk_done,
      output blk_num,
      output blk_slot,
      output wr_tick,
      output time_lost,
      output band_lost
  );
  modport dst(
      input time_valid,
      input word_done,
      input blk_done,
      input blk_num,
      input blk_slot,
      input wr_tick,
      input time_lost,
      input band_lost
  );
endinterface

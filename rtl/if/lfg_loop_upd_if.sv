// Loop words written back to the scheduler, and event retirement
interface lfg_loop_upd_if;
  import lfg_pkg::*;

  logic                  upd_valid;
  loop_upd_t             upd;
  logic                  retire_valid;
  logic      [ChanW-1:0] retire_chan;

  modport loop(output upd_valid, output upd, output retire_valid, output retire_chan);
  modport sched(input upd_valid, input upd, input retire_valid, input retire_chan);
endinterface

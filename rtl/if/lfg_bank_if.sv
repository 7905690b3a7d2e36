// Active configuration bank per channel, and the copy-forward trigger
interface lfg_bank_if;
  import lfg_pkg::*;

  logic [NumChannels-1:0] active;
  logic                   flip_valid;
  logic [      ChanW-1:0] flip_chan;

  modport sched(output active, output flip_valid, output flip_chan);
  modport unit(input active, input flip_valid, input flip_chan);
endinterface

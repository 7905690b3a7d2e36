// Open epoch table to the scheduler, channel membership back
interface lfg_epoch_if;
  import lfg_pkg::*;

  epoch_entry_t [ OpenEpochs-1:0] entry;
  logic         [NumChannels-1:0] member;
  logic                           halt_valid;
  logic         [      ChanW-1:0] halt_chan;

  modport meas(output entry, input member, input halt_valid, input halt_chan);
  modport sched(input entry, output member, output halt_valid, output halt_chan);
endinterface

// Active configuration bank per channel, bank flips, copy-forward and the
// lock of the banked registers
interface lfg_bank_if;
  import lfg_pkg::*;

  logic [NumChannels-1:0] active;
  logic                   flip_valid;
  logic [      ChanW-1:0] flip_chan;
  logic                   copy_valid;
  logic [      ChanW-1:0] copy_chan;
  logic [NumChannels-1:0] lock;

  modport sched(
      output active,
      output flip_valid,
      output flip_chan,
      input copy_valid,
      input copy_chan,
      input lock
  );
  modport rcfg(
      input active,
      input flip_valid,
      input flip_chan,
      output copy_valid,
      output copy_chan,
      output lock
  );
  modport unit(
      input active,
      input flip_valid,
      input flip_chan,
      input copy_valid,
      input copy_chan,
      input lock
  );
endinterface

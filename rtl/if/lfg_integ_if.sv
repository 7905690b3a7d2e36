// Integration boundary of a channel for the target period of a commit: bit
// start and length of the active bank, and the length of the shadow bank
interface lfg_integ_if;
  import lfg_pkg::*;

  logic                 req;
  logic [    ChanW-1:0] chan;
  logic                 ack;
  logic [  PeriodW-1:0] bit_start;
  logic [IntegLenW-1:0] len_old;
  logic [IntegLenW-1:0] len_new;

  modport rcfg(output req, output chan, input ack, input bit_start, input len_old, input len_new);
  modport loop(input req, input chan, output ack, output bit_start, output len_old, output len_new);
endinterface

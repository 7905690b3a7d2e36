// Phase lock after each complete integration, from the loop processor to the
// guard watch. A pulse comes at least two cycles before its dump retires.
interface lfg_guard_if;
  import lfg_pkg::*;

  logic               valid;
  logic [  ChanW-1:0] chan;
  logic               bank;
  logic [PeriodW-1:0] period;
  logic               locked;

  modport loop(output valid, output chan, output bank, output period, output locked);
  modport rcfg(input valid, input chan, input bank, input period, input locked);
endinterface

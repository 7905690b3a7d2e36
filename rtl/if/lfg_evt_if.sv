// Dump and latch events from one engine, in sample order, never stalled
interface lfg_evt_if;
  import lfg_pkg::*;

  logic valid;
  evt_t evt;

  modport engine(output valid, output evt);
  modport loop(input valid, input evt);
endinterface

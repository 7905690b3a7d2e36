// Completed latch records from the loop processor, never stalled
interface lfg_latch_if;
  import lfg_pkg::*;

  logic valid;
  obs_t obs;

  modport loop(output valid, output obs);
  modport meas(input valid, input obs);
endinterface

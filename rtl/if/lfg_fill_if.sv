// Acquisition code buffer fill from the code generator's third path
interface lfg_fill_if;
  import lfg_pkg::*;

  localparam int unsigned FillChips = 8;

  logic                 req_valid;
  logic                 req_ready;
  logic [    ChanW-1:0] chan;
  logic                 active;
  logic                 data_valid;
  logic [FillChips-1:0] data;
  logic                 data_last;
  logic [    ChipW-1:0] length;
  logic                 err;

  modport acq(
      output req_valid,
      output chan,
      output active,
      input req_ready,
      input data_valid,
      input data,
      input data_last,
      input length,
      input err
  );
  modport generator(
      input req_valid,
      input chan,
      input active,
      output req_ready,
      output data_valid,
      output data,
      output data_last,
      output length,
      output err
  );
endinterface

// Read of a parked channel's loop state image for a snapshot
interface lfg_loop_image_if;
  import lfg_pkg::*;

  logic                    req;
  logic        [ChanW-1:0] chan;
  logic                    valid;
  loop_image_t             image;

  modport seq(output req, output chan, input valid, input image);
  modport loop(input req, input chan, output valid, output image);
endinterface

// Loop state initialisation for a start or restore
interface lfg_loop_init_if;
  import lfg_pkg::*;

  logic                    req;
  logic        [ChanW-1:0] chan;
  loop_words_t             words;
  logic                    ack;

  modport seq(output req, output chan, output words, input ack);
  modport loop(input req, input chan, input words, output ack);
endinterface

// Loop state initialisation for a start, restore or rollback. With full set
// the loop state is loaded from the image, otherwise it starts from the words.
interface lfg_loop_init_if;
  import lfg_pkg::*;

  logic                    req;
  logic        [ChanW-1:0] chan;
  loop_words_t             words;
  logic                    full;
  loop_image_t             image;
  logic                    ack;

  modport seq(output req, output chan, output words, output full, output image, input ack);
  modport loop(input req, input chan, input words, input full, input image, output ack);
endinterface

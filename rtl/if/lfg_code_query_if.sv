// Code and secondary code lengths of one bank of a channel
interface lfg_code_query_if;
  import lfg_pkg::*;

  logic               req;
  logic [  ChanW-1:0] chan;
  logic               bank;
  logic               ack;
  logic [  ChipW-1:0] code_len;
  logic [SecIdxW-1:0] sec_len;

  modport requester(output req, output chan, output bank, input ack, input code_len, input sec_len);
  modport generator(input req, input chan, input bank, output ack, output code_len, output sec_len);
endinterface

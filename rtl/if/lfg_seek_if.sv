// Code seek on the generator's third path, for restores and starts
interface lfg_seek_if;
  import lfg_pkg::*;

  logic                      req_valid;
  logic                      req_ready;
  logic        [  ChanW-1:0] chan;
  logic                      bank;
  logic        [  ChipW-1:0] chip;
  logic        [SecIdxW-1:0] sec;
  logic        [PeriodW-1:0] period;
  logic        [       39:0] advance;
  logic                      rsp_valid;
  code_state_t               rsp_base;
  logic                      rsp_err;

  modport seq(
      output req_valid,
      output chan,
      output bank,
      output chip,
      output sec,
      output period,
      output advance,
      input req_ready,
      input rsp_valid,
      input rsp_base,
      input rsp_err
  );
  modport generator(
      input req_valid,
      input chan,
      input bank,
      input chip,
      input sec,
      input period,
      input advance,
      output req_ready,
      output rsp_valid,
      output rsp_base,
      output rsp_err
  );
endinterface

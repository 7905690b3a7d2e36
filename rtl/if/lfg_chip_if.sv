// Chip window request from the scheduler to one window generator
interface lfg_chip_if;
  import lfg_pkg::*;

  logic         req_valid;
  logic         req_ready;
  chip_req_t    req;
  logic         rsp_valid;
  chip_window_t rsp;

  modport requester(output req_valid, output req, input req_ready, input rsp_valid, input rsp);
  modport generator(input req_valid, input req, output req_ready, output rsp_valid, output rsp);
endinterface

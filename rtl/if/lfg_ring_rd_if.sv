// Sample ring read port, one per engine prefetch
interface lfg_ring_rd_if;
  import lfg_pkg::*;

  logic                 req;
  logic                 band;
  logic [RingAddrW-1:0] addr;
  logic                 gnt;
  logic                 rvalid;
  logic [    WordW-1:0] rdata;
  logic                 two_bit;

  modport requester(
      output req,
      output band,
      output addr,
      input gnt,
      input rvalid,
      input rdata,
      input two_bit
  );
  modport ring(
      input req,
      input band,
      input addr,
      output gnt,
      output rvalid,
      output rdata,
      output two_bit
  );
endinterface

// Internal register bus from the APB slave to one unit. A unit answers zero
// read data with every write and every error.
interface lfg_reg_if;
  import lfg_pkg::*;

  logic                req;
  logic                write;
  logic [ApbAddrW-1:0] addr;
  logic [    RegW-1:0] wdata;
  logic [  RegW/8-1:0] wstrb;
  logic                ack;
  logic [    RegW-1:0] rdata;
  logic                err;

  modport master(
      output req,
      output write,
      output addr,
      output wdata,
      output wstrb,
      input ack,
      input rdata,
      input err
  );
  modport unit(
      input req,
      input write,
      input addr,
      input wdata,
      input wstrb,
      output ack,
      output rdata,
      output err
  );
endinterface

// Guard snapshots, software snapshots and rollbacks, from reconfiguration to
// the snapshot and restore sequencer
interface lfg_rcfg_seq_if;
  import lfg_pkg::*;

  logic                        req;
  rseq_kind_e                  kind;
  logic       [     ChanW-1:0] chan;
  logic       [GuardSlotW-1:0] slot;
  logic                        to_ring;
  logic       [    BlockW-1:0] block;
  logic                        bank;
  logic                        ack;

  logic                        done;
  rseq_kind_e                  done_kind;
  logic       [     ChanW-1:0] done_chan;
  logic                        done_err;

  logic                        cancel;
  logic       [     ChanW-1:0] cancel_chan;

  modport rcfg(
      output req,
      output kind,
      output chan,
      output slot,
      output to_ring,
      output block,
      output bank,
      input ack,
      input done,
      input done_kind,
      input done_chan,
      input done_err,
      output cancel,
      output cancel_chan
  );
  modport seq(
      input req,
      input kind,
      input chan,
      input slot,
      input to_ring,
      input block,
      input bank,
      output ack,
      output done,
      output done_kind,
      output done_chan,
      output done_err,
      input cancel,
      input cancel_chan
  );
endinterface

// Burst descriptor into one engine and its write-back
interface lfg_burst_if;
  import lfg_pkg::*;

  logic           desc_valid;
  logic           desc_ready;
  burst_desc_t    desc;
  burst_samples_t samples;
  logic           wb_valid;
  burst_wb_t      wb;
  logic           busy;

  modport sched(
      output desc_valid,
      output desc,
      output samples,
      input desc_ready,
      input wb_valid,
      input wb,
      input busy
  );
  modport engine(
      input desc_valid,
      input desc,
      input samples,
      output desc_ready,
      output wb_valid,
      output wb,
      output busy
  );
endinterface

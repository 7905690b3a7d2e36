// Correlator engine with its interfaces opened into ports, for equivalence runs
module lfg_corr_engine_open
  import lfg_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           desc_valid,
    input  burst_desc_t    desc,
    input  burst_samples_t samples,
    output logic           desc_ready,
    output logic           wb_valid,
    output burst_wb_t      wb,
    output logic           busy,
    output logic           evt_valid,
    output evt_t           evt
);

  lfg_burst_if burst ();
  lfg_evt_if events ();

  assign burst.desc_valid = desc_valid;
  assign burst.desc       = desc;
  assign burst.samples    = samples;
  assign desc_ready       = burst.desc_ready;
  assign wb_valid         = burst.wb_valid;
  assign wb               = burst.wb;
  assign busy             = burst.busy;
  assign evt_valid        = events.valid;
  assign evt              = events.evt;

  lfg_corr_engine u_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .burst(burst),
      .evt  (events)
  );

endmodule

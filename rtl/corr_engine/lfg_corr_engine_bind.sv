// Checker binding for every correlator engine instance
bind lfg_corr_engine lfg_corr_engine_checker #(
    .EngineId(EngineId)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .desc_valid(burst.desc_valid),
    .desc_ready(burst.desc_ready),
    .desc      (burst.desc),
    .wb_valid  (burst.wb_valid),
    .wb        (burst.wb),
    .busy      (burst.busy),
    .evt_valid (evt.valid),
    .evt       (evt.evt)
);

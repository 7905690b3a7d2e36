// Checker binding for every correlator engine instance
bind lfg_corr_engine lfg_corr_engine_checker #(
    .EngineId(EngineId)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .desc_valid     (burst.desc_valid),
    .desc_ready     (burst.desc_ready),
    .desc           (burst.desc),
    .wb_valid       (burst.wb_valid),
    .wb             (burst.wb),
    .busy           (burst.busy),
    .evt_valid      (evt.valid),
    .evt            (evt.evt),
    .acc_load       (u_accum.s6_valid_q && u_accum.s6_first_q),
    .acc_step       (u_accum.s7_valid_q),
    .acc_step_last  (u_accum.s7_last_q),
    .run            (run_q),
    .run_car_fw     (u_front.car_fw1),
    .run_code_fw    (u_front.code_fw1),
    .slot_car_fw    (slot_q[run_slot_q].words.car_fw),
    .slot_code_fw   (slot_q[run_slot_q].words.code_fw),
    .group_valid    (u_front.s4_valid_q),
    .group_first    (u_front.s4_first_q),
    .group_switched (slot_q[u_front.s4_tag_q].switched),
    .group_armed    (const_q[u_front.s4_tag_q].dump_armed),
    .group_new      (u_front.s4_new_q),
    .group_dump_side(u_front.dump_side4)
);

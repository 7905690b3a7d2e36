// Checker bind of the reconfiguration unit, for simulation only
bind lfg_reconfig lfg_reconfig_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .pending       (pending_q),
    .guard_open    (guard_q),
    .lock          (lock_q),
    .slot          (slot_q),
    .slot_held     (slot_held_q),
    .slot_busy     (slot_busy_q),
    .free_slot     (free_slot),
    .cause         (cause_q),
    .halt          (sched.halt),
    .accept_valid  (sched.accept_valid),
    .accept_chan   (sched.accept_chan),
    .accept_guarded(sched.accept_guarded),
    .seq_req       (seq.req),
    .seq_ack       (seq.ack),
    .seq_kind      (seq.kind),
    .seq_chan      (seq.chan)
);

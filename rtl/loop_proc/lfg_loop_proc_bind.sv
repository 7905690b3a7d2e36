// Binds the loop processor checker
bind lfg_loop_proc lfg_loop_proc_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .push0       (evt0.valid),
    .push1       (evt1.valid),
    .full0       (fifo_full[0]),
    .full1       (fifo_full[1]),
    .issue_valid (issue.valid),
    .issue_kind  (issue.kind),
    .issue_chan  (issue.chan),
    .busy        (busy_q),
    .retire_valid(upd.retire_valid),
    .retire_chan (upd.retire_chan),
    .upd_valid   (upd.upd_valid),
    .upd_chan    (upd.upd.chan),
    .upd_code_fw (upd.upd.words.code_fw),
    .park_push   (park_push),
    .park_pop    (park_pop),
    .latch_valid (latch.valid)
);

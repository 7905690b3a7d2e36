// Binds the record prompt checker to the front state write
bind lfg_loop_proc lfg_loop_prompt_checker u_prompt_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .write_en(state_a_write_en),
    .complete(u_front.s3_q.complete),
    .sum_i   (u_front.s3_q.prompt_i),
    .sum_q   (u_front.s3_q.prompt_q),
    .prompt_i(state_a_next.prompt_i),
    .prompt_q(state_a_next.prompt_q),
    .pscale  (state_a_next.pscale)
);

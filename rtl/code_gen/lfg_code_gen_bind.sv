// Checker binding for the code generator
bind lfg_code_gen lfg_code_gen_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .chip0_req_valid(chip0.req_valid),
    .chip0_req_ready(chip0.req_ready),
    .chip0_req(chip0.req),
    .chip0_rsp_valid(chip0.rsp_valid),
    .chip0_rsp(chip0.rsp),
    .chip1_req_valid(chip1.req_valid),
    .chip1_req_ready(chip1.req_ready),
    .chip1_req(chip1.req),
    .chip1_rsp_valid(chip1.rsp_valid),
    .chip1_rsp(chip1.rsp),
    .seek_req_valid(seek.req_valid),
    .seek_req_ready(seek.req_ready),
    .seek_rsp_valid(seek.rsp_valid),
    .reg_req(reg_bus.req),
    .reg_ack(reg_bus.ack),
    .query_req(query.req),
    .query_ack(query.ack),
    .cfg_req(cfg_req),
    .cfg_gnt(cfg_gnt),
    .cfg_wr_en(cfg_wr_en),
    .cfg_wr_addr(cfg_wr_addr),
    .code_req(code_req),
    .code_gnt(code_gnt),
    .code_ram_ready(code_ram_ready),
    .sec_flip({
      u_window1.sec_bit0_q ^ u_window1.sec_bit1_q, u_window0.sec_bit0_q ^ u_window0.sec_bit1_q
    })
);

bind lfg_code_gen_window lfg_code_gen_window_checker u_window_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .mask_update(mask_update)
);

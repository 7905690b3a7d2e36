// Checker bind of the register block, for simulation only
bind lfg_regs lfg_regs_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .pslverr(pslverr),
    .bus_req({
      loop_reg.req,
      code_reg.req,
      sched_reg.req,
      acq_reg.req,
      time_reg.req,
      meas_reg.req,
      dma_reg.req,
      sample_reg.req
    }),
    .bus_ack(bus_ack),
    .bus_addr(bus_addr_q),
    .bus_write(bus_write_q),
    .bus_wdata(bus_wdata_q),
    .bus_wstrb(bus_wstrb_q),
    .status(u_global.status_q),
    .enable(u_global.enable_q),
    .set_bits(u_global.set_bits),
    .irq(irq)
);

// ============================================================================
// cas_mpu_bind.sv : binds the MPU checker
// ============================================================================
bind cas_mpu cas_mpu_chk u_cas_mpu_chk (
    .clk(clk),
    .rst_in(rst),
    .core_rst_in(core_rst),
    .rb_req(mpu_rb.req),
    .rb_we(mpu_rb.we),
    .rb_host(mpu_rb.host),
    .rb_err(mpu_rb.err),
    .on_mpu(on_mpu),
    .mpu_write(mpu_write),
    .mpu_changed(mpu_changed),
    .lock(lock_q),
    .ls_pending(ls_pending),
    .host_pending(host_pending),
    .dma_pending(dma_pending),
    .stopped(stopped_q),
    .first({host.addr_first, dma.addr_first, ls1.addr_first, ls0.addr_first, fetch.addr_first}),
    .last({host.addr_last, dma.addr_last, ls1.addr_last, ls0.addr_last, fetch.addr_last}),
    .valid({host.valid, dma.valid, ls1.valid, ls0.valid, fetch.valid}),
    .window({1'b0, 1'b0, ls1.window, ls0.window, 1'b0})
);

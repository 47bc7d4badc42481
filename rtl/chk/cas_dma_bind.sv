// ============================================================================
// cas_dma_bind.sv : binds the DMA checker
// ============================================================================
bind cas_dma cas_dma_chk #(
    .ROW_W(ROW_W)
) u_cas_dma_chk (
    .clk          (clk),
    .rst_in       (rst),
    .ar_valid     (sysbus.ar_valid),
    .ar_ready     (sysbus.ar_ready),
    .ar_addr      (sysbus.ar_addr),
    .ar_id        (sysbus.ar_id),
    .ar_len       (sysbus.ar_len),
    .r_valid      (sysbus.r_valid),
    .r_id         (sysbus.r_id),
    .r_last       (sysbus.r_last),
    .aw_valid     (sysbus.aw_valid),
    .aw_ready     (sysbus.aw_ready),
    .aw_addr      (sysbus.aw_addr),
    .aw_id        (sysbus.aw_id),
    .aw_len       (sysbus.aw_len),
    .w_valid      (sysbus.w_valid),
    .w_ready      (sysbus.w_ready),
    .w_data       (sysbus.w_data),
    .w_last       (sysbus.w_last),
    .b_valid      (sysbus.b_valid),
    .b_id         (sysbus.b_id),
    .dtcm_req     (dtcm.req),
    .dtcm_gnt     (dtcm.gnt),
    .dtcm_bank_sel(dtcm.bank_sel),
    .dtcm_row     (dtcm.row),
    .dtcm_rd      (dtcm.rd),
    .dtcm_wdata   (dtcm.wdata),
    .pending      (pending),
    .lookup_valid (mpu.valid),
    .done         (done),
    .err          (err)
);

// ============================================================================
// cas_sysbus_merge_bind.sv : binds the system-bus merge checker
// ============================================================================
bind cas_sysbus_merge cas_sysbus_merge_chk u_cas_sysbus_merge_chk (
    .clk            (clk),
    .rst_in         (rst),
    .sys_ar_valid   (sys.ar_valid),
    .sys_ar_ready   (sys.ar_ready),
    .sys_ar_addr    (sys.ar_addr),
    .sys_ar_id      (sys.ar_id),
    .sys_ar_prot    (sys.ar_prot),
    .sys_r_valid    (sys.r_valid),
    .sys_r_id       (sys.r_id),
    .sys_r_last     (sys.r_last),
    .sys_aw_valid   (sys.aw_valid),
    .sys_aw_id      (sys.aw_id),
    .dma_ar_valid   (dma.ar_valid),
    .dma_r_valid    (dma.r_valid),
    .refill_ar_valid(refill.ar_valid),
    .refill_r_valid (refill.r_valid)
);

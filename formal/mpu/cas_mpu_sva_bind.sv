// ============================================================================
// cas_mpu_sva_bind.sv : binds the MPU and lookup properties
// ============================================================================
bind cas_mpu cas_mpu_sva #(
    .SETTINGS_W(2 + MPU_REGIONS * (1 + 2 * GRAN_W + 3 + USER_W))
) u_cas_mpu_sva (
    .clk         (clk),
    .rst         (rst),
    .core_rst    (core_rst),
    .settings    ({enable_q, lock_q, rgn_en_q, rgn_first_q, rgn_last_q, rgn_sup_q, rgn_user_q}),
    .rb_req      (mpu_rb.req),
    .rb_we       (mpu_rb.we),
    .rb_host     (mpu_rb.host),
    .ls_pending  (ls_pending),
    .host_pending(host_pending),
    .dma_pending (dma_pending),
    .lock        (lock_q),
    .fault       (stopped_q),
    .dma_check   (dma_check.allow),
    .dma_allow   (dma.allow)
);

bind cas_mpu cas_mpu_lookup_sva #(
    .GRAN_W(GRAN_W),
    .PORT_NAME("fetch")
) u_cas_mpu_lookup_sva_fetch (
    .clk       (clk),
    .rst       (rst),
    .enable    (enable_q),
    .rgn_en    (rgn_en_q),
    .rgn_first (rgn_first_q),
    .rgn_last  (rgn_last_q),
    .rgn_sup   (rgn_sup_q),
    .rgn_user  (rgn_user_q),
    .valid     (fetch.valid),
    .addr_first(fetch.addr_first),
    .addr_last (fetch.addr_last),
    .window    (1'b0),
    .access    (fetch.access),
    .priv      (fetch.priv),
    .domain    (fetch.domain),
    .allow     (fetch.allow)
);

bind cas_mpu cas_mpu_lookup_sva #(
    .GRAN_W(GRAN_W),
    .PORT_NAME("ls0")
) u_cas_mpu_lookup_sva_ls0 (
    .clk       (clk),
    .rst       (rst),
    .enable    (enable_q),
    .rgn_en    (rgn_en_q),
    .rgn_first (rgn_first_q),
    .rgn_last  (rgn_last_q),
    .rgn_sup   (rgn_sup_q),
    .rgn_user  (rgn_user_q),
    .valid     (ls0.valid),
    .addr_first(ls0.addr_first),
    .addr_last (ls0.addr_last),
    .window    (ls0.window),
    .access    (ls0.access),
    .priv      (ls0.priv),
    .domain    (ls0.domain),
    .allow     (ls0.allow)
);

bind cas_mpu cas_mpu_lookup_sva #(
    .GRAN_W(GRAN_W),
    .PORT_NAME("ls1")
) u_cas_mpu_lookup_sva_ls1 (
    .clk       (clk),
    .rst       (rst),
    .enable    (enable_q),
    .rgn_en    (rgn_en_q),
    .rgn_first (rgn_first_q),
    .rgn_last  (rgn_last_q),
    .rgn_sup   (rgn_sup_q),
    .rgn_user  (rgn_user_q),
    .valid     (ls1.valid),
    .addr_first(ls1.addr_first),
    .addr_last (ls1.addr_last),
    .window    (ls1.window),
    .access    (ls1.access),
    .priv      (ls1.priv),
    .domain    (ls1.domain),
    .allow     (ls1.allow)
);

bind cas_mpu cas_mpu_lookup_sva #(
    .GRAN_W(GRAN_W),
    .PORT_NAME("dma")
) u_cas_mpu_lookup_sva_dma (
    .clk       (clk),
    .rst       (rst),
    .enable    (enable_q),
    .rgn_en    (rgn_en_q),
    .rgn_first (rgn_first_q),
    .rgn_last  (rgn_last_q),
    .rgn_sup   (rgn_sup_q),
    .rgn_user  (rgn_user_q),
    .valid     (dma_check.valid),
    .addr_first(dma_check.addr_first),
    .addr_last (dma_check.addr_last),
    .window    (1'b0),
    .access    (dma_check.access),
    .priv      (dma_check.priv),
    .domain    (dma_check.domain),
    .allow     (dma_check.allow)
);

bind cas_mpu cas_mpu_lookup_sva #(
    .GRAN_W(GRAN_W),
    .PORT_NAME("host")
) u_cas_mpu_lookup_sva_host (
    .clk       (clk),
    .rst       (rst),
    .enable    (enable_q),
    .rgn_en    (rgn_en_q),
    .rgn_first (rgn_first_q),
    .rgn_last  (rgn_last_q),
    .rgn_sup   (rgn_sup_q),
    .rgn_user  (rgn_user_q),
    .valid     (host.valid),
    .addr_first(host.addr_first),
    .addr_last (host.addr_last),
    .window    (1'b0),
    .access    (host.access),
    .priv      (host.priv),
    .domain    (host.domain),
    .allow     (host.allow)
);

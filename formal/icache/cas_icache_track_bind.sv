// ============================================================================
// cas_icache_track_bind.sv : binds the line tracker to the cache bench
// ============================================================================
// The tracked line is one of the bench's pool, looked up often and changed
// under invalidations by the random test.
bind tb_icache cas_icache_track u_track (
    .clk        (clk),
    .rst        (rst),
    .core_rst   (core_rst),
    .track      (cas_fetch_pkg::LINE_ADDR_W'(32'h8000_00A0 >> 5)),
    .inv_all    (ctl.inv_all),
    .inv_line   (ctl.inv_line),
    .inv_addr   (ctl.inv_addr),
    .look       (look),
    .look_line  (look_line),
    .look_window(look_window),
    .ar_valid   (bus.ar_valid),
    .ar_ready   (bus.ar_ready),
    .ar_addr    (bus.ar_addr),
    .r_valid    (bus.r_valid),
    .r_data     (bus.r_data),
    .r_last     (bus.r_last),
    .r_err      (bus.r_err),
    .f2_cached  (f2_cached),
    .f2_miss    (f2_miss),
    .f2_error   (f2_error),
    .f2_data    (f2_data)
);

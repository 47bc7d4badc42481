// ============================================================================
// cas_lsu_bind.sv : binds the load-store unit checker
// ============================================================================
bind cas_lsu cas_lsu_chk #(
    .ROW_W(ROW_W)
) u_cas_lsu_chk (
    .clk           (clk),
    .rst_in        (rst),
    .ex2_commit    (ex2_commit),
    .ex2           (ex2),
    .hold          (hold),
    .stall         (stall),
    .push          (push),
    .new_present   (new_present),
    .ex3_wait      (ex3_wait),
    .ex3_present   (ex3_present),
    .ex3_req       (ex3_req),
    .ex3_rows      (ex3_rows),
    .skid_wait     (skid_wait),
    .skid_present  (skid_present),
    .ex3_free      (ex3_free),
    .gnt           (gnt),
    .ex4_valid     (ex4_valid),
    .ex4_info      (ex4_info),
    .ex4_port0     (ex4_port0),
    .rvalid        ({dtcm_ls1.rvalid, dtcm_ls0.rvalid}),
    .rb_req        (core_rb.req),
    .rb_we         (core_rb.we),
    .rb_commit     (core_rb.commit),
    .rb_ready      (core_rb.ready),
    .rb_err        (core_rb.err),
    .rb_promise    (core_rb.promise),
    .ctrl_go       (ctrl_go),
    .ctrl_we       (ctrl_we),
    .ctrl_done_q   (ctrl_done_q),
    .ctrl_err_q    (ctrl_err_q),
    .stores_pending(stores_pending)
);

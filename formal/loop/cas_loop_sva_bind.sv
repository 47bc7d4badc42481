// ============================================================================
// cas_loop_sva_bind.sv : binds the loop sequencing properties
// ============================================================================
bind cas_loop cas_loop_sva u_cas_loop_sva (
    .clk        (clk),
    .rst        (rst),
    .loop_commit(loop_commit),
    .loop_eval  (loop_eval),
    .loops      (loops),
    .rb_req     (loop_rb.req),
    .rb_we      (loop_rb.we),
    .rb_addr    (loop_rb.addr),
    .rb_commit  (loop_rb.commit),
    .rb_ready   (loop_rb.ready),
    .rb_err     (loop_rb.err)
);

// ============================================================================
// cas_fetch_bind.sv : binds the fetch checker
// ============================================================================
bind cas_fetch cas_fetch_chk u_cas_fetch_chk (
    .clk         (clk),
    .rst         (rst),
    .core_rst    (core_rst),
    .queue_count (queue_count),
    .pop         (pop),
    .push_valid  (push_valid),
    .view_valid  (view_valid),
    .queue_flush (queue_flush),
    .fb_valid    (fb_valid),
    .fb          (fb),
    .fb_ready    (fb_ready),
    .redirect    (redirect),
    .commit_valid(loop_commit.valid),
    .commit_setup(loop_commit.setup),
    .arch_loops  (arch_loops),
    .rb_req      (loop_rb.req),
    .rb_we       (loop_rb.we),
    .rb_commit   (loop_rb.commit),
    .rb_err      (loop_rb.err),
    .fetch_gnt   (fetch_gnt),
    .host_req    (itcm_host.req),
    .host_we     (itcm_host.we),
    .host_addr   (itcm_host.addr),
    .host_gnt    (itcm_host.gnt),
    .host_rvalid (itcm_host.rvalid)
);

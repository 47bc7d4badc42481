// ============================================================================
// cas_decode_bind.sv : binds the decode checker
// ============================================================================
bind cas_pipe cas_decode_chk u_cas_decode_chk (
    .clk       (clk),
    .rst_in    (rst),
    .fb_valid  (fb_valid),
    .fb_ready  (fb_ready),
    .hazard    (hazard),
    .flush     (flush),
    .ex1_adv   (ex1_adv),
    .ex2_commit(ex2_commit),
    .ls_hold   (ls_hold),
    .ls_stall  (ls_stall),
    .ld_tags   (ld_tags),
    .ls_ex2    (ls_ex2),
    .ex1       (ex1_q),
    .ex2       (ex2_q),
    .trap_req  (trap_req),
    .arch_pc   (u_commit.arch_pc_q),
    .trap_sts  (trap_sts),
    .step_mode (u_commit.step_mode_q),
    .running   (running),
    .waiting   (waiting),
    .dbg_req   (dbg_reg.req),
    .dbg_we    (dbg_reg.we),
    .dbg_class (dbg_reg.cls),
    .dbg_index (dbg_reg.idx),
    .dbg_access(dbg_access),
    .v0_pred   (p_opnd[SLOT_V0][0]),
    .s_write   (s_write),
    .v_write   (v_write)
);

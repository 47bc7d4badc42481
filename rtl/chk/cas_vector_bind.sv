// ============================================================================
// cas_vector_bind.sv : binds the vector slot checkers
// ============================================================================
// The slots have no reset, so their checkers are bound in the core, where the
// core reset that clears the issue stage is at hand.
bind cas_core cas_vector_chk #(
    .SLOT(0)
) u_cas_v0_chk (
    .clk   (clk),
    .rst_in(core_rst),
    .en    (ex1_adv),
    .issue (v0_issue),
    .result(v0_result)
);

bind cas_core cas_vector_chk #(
    .SLOT(1)
) u_cas_v1_chk (
    .clk   (clk),
    .rst_in(core_rst),
    .en    (ex1_adv),
    .issue (v1_issue),
    .result(v1_result)
);

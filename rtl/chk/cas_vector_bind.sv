// ============================================================================
// cas_vector_bind.sv : binds the vector slot checkers
// ============================================================================
// The slots have no reset, so their checkers are bound in the core, where the
// core reset that clears the issue stage is at hand.
bind cas_core cas_vector_chk #(
    .SLOT(0)
) u_cas_v0_chk (
    .clk       (clk),
    .rst_in    (core_rst),
    .en        (ex1_adv),
    .issue     (v0_issue),
    .result    (v0_result),
    .v0_unit   (u_v0.unit),
    .v0_unit_q (u_v0.unit_q),
    .fft_result(u_v0.fft_result)
);

bind cas_core cas_vector_chk #(
    .SLOT(1)
) u_cas_v1_chk (
    .clk       (clk),
    .rst_in    (core_rst),
    .en        (ex1_adv),
    .issue     (v1_issue),
    .result    (v1_result),
    .v0_unit   ('0),
    .v0_unit_q ('0),
    .fft_result('0)
);

// ============================================================================
// cas_vector_bind.sv : binds the vector slot checkers
// ============================================================================
bind cas_v0 cas_vector_chk #(
    .SLOT(0)
) u_cas_vector_chk (
    .clk   (clk),
    .en    (en),
    .issue (issue),
    .result(result)
);

bind cas_v1 cas_vector_chk #(
    .SLOT(1)
) u_cas_vector_chk (
    .clk   (clk),
    .en    (en),
    .issue (issue),
    .result(result)
);

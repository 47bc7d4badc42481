// ============================================================================
// cas_vector_tb_bind.sv : slot checkers of the vector testbench
// ============================================================================
// The testbench drives the slots from its first cycle and has no reset, so
// the checkers take that cycle as their reset.
bind tb_vector cas_vector_chk #(
    .SLOT(0)
) u_v0_m_chk (
    .clk       (clk),
    .rst_in    (cycle == 0),
    .en        (en),
    .issue     (issue[0]),
    .result    (result_m[0]),
    .v0_unit   (u_v0_m.unit),
    .v0_unit_q (u_v0_m.unit_q),
    .fft_result(u_v0_m.fft_result)
);

bind tb_vector cas_vector_chk #(
    .SLOT(1)
) u_v1_m_chk (
    .clk       (clk),
    .rst_in    (cycle == 0),
    .en        (en),
    .issue     (issue[1]),
    .result    (result_m[1]),
    .v0_unit   ('0),
    .v0_unit_q ('0),
    .fft_result('0)
);

bind tb_vector cas_vector_chk #(
    .SLOT(0)
) u_v0_n_chk (
    .clk       (clk),
    .rst_in    (cycle == 0),
    .en        (en),
    .issue     (issue[0]),
    .result    (result_n[0]),
    .v0_unit   (u_v0_n.unit),
    .v0_unit_q (u_v0_n.unit_q),
    .fft_result(u_v0_n.fft_result)
);

bind tb_vector cas_vector_chk #(
    .SLOT(1)
) u_v1_n_chk (
    .clk       (clk),
    .rst_in    (cycle == 0),
    .en        (en),
    .issue     (issue[1]),
    .result    (result_n[1]),
    .v0_unit   ('0),
    .v0_unit_q ('0),
    .fft_result('0)
);

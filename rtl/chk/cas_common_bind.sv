// ============================================================================
// cas_common_bind.sv : binds of the RAM wrapper checkers
// ============================================================================
bind cas_ram_sp cas_common_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk   (clk),
    .access(ce),
    .addr  (addr)
);

bind cas_ram_1r1w cas_common_chk #(
    .DEPTH(DEPTH)
) u_write_chk (
    .clk   (clk),
    .access(we),
    .addr  (waddr)
);

bind cas_ram_1r1w cas_common_chk #(
    .DEPTH(DEPTH)
) u_read_chk (
    .clk   (clk),
    .access(re),
    .addr  (raddr)
);

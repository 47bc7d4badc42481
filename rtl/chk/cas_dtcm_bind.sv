// ============================================================================
// cas_dtcm_bind.sv : binds the DTCM checker
// ============================================================================
bind cas_dtcm cas_dtcm_chk #(
    .ROW_W(ROW_W)
) u_cas_dtcm_chk (
    .clk        (clk),
    .rst_in     (rst),
    .ls_rst     (ls_rst),
    .req        (req),
    .bank_sel   (bank_sel),
    .row        (row),
    .rd         (rd),
    .be         (be),
    .wdata      (wdata),
    .gnt        (gnt),
    .rvalid     (rvalid_q),
    .bank_busy  (bank_busy),
    .bank_access(bank_access),
    .urgent     (urgent),
    .wait_cycles(wait_cycles),
    .bound      (cfg.bound)
);

// ============================================================================
// cas_dtcm_ecc_bind.sv : binds the DTCM bank and log checkers
// ============================================================================
bind cas_dtcm_bank cas_dtcm_bank_chk #(
    .ROW_W       (ROW_W),
    .MACRO_ADDR_W(MACRO_ADDR_W)
) u_cas_dtcm_bank_chk (
    .clk        (clk),
    .rst_in     (rst),
    .access     (access),
    .rd         (rd),
    .be         (be),
    .idle       (idle),
    .pending    (pending_q),
    .pending_row(row_q),
    .pending_be (be_q),
    .status     (status),
    .wb_go      (wb_go),
    .wb_load    (wb_load),
    .macro_ce   (macro_ce),
    .macro_we   (macro_we),
    .macro_addr (macro_addr),
    .macro_wdata(macro_wdata),
    .macro_rdata(macro_rdata)
);

bind cas_dtcm_ecc cas_dtcm_ecc_chk #(
    .ROW_W(ROW_W)
) u_cas_dtcm_ecc_chk (
    .clk                (clk),
    .rst_in             (rst),
    .corrected_q        (corrected_q),
    .uncorrectable_q    (uncorrectable_q),
    .clear_corrected    (clear_corrected),
    .clear_uncorrectable(clear_uncorrectable),
    .any_corrected      (any_corrected),
    .any_uncorrectable  (any_uncorrectable),
    .log_kind_q         (log_kind_q),
    .log_where          ({log_row_q, log_bank_q, log_half_q}),
    .log_syndrome_q     (log_syndrome_q),
    .log_req_q          (log_req_q),
    .arm_q              (arm_q),
    .inject_used        (inject_used)
);

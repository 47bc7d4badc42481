// ============================================================================
// cas_dma_fair_bind.sv : binds the weighted fair pick checker
// ============================================================================
bind cas_dma_fair cas_dma_fair_chk #(
    .TIME_W(TIME_W)
) u_cas_dma_fair_chk (
    .clk      (clk),
    .rst_in   (rst),
    .req      (req),
    .first    (first),
    .pick     (pick),
    .pick_chan(pick_chan),
    .time_q   (time_q)
);

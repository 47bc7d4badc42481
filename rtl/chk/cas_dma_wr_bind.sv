// ============================================================================
// cas_dma_wr_bind.sv : binds the DMA staging pool checker
// ============================================================================
bind cas_dma_wr cas_dma_wr_chk u_cas_dma_wr_chk (
    .clk      (clk),
    .rst_in   (rst),
    .blk      (blk_q),
    .blk_chan (blk_chan_q),
    .order    (order_q),
    .take_ptr (take_ptr_q),
    .issue_ptr(issue_ptr_q),
    .send_ptr (send_ptr_q),
    .aw_valid (aw_valid_q),
    .job_head (job_head_q),
    .job_tail (job_tail_q),
    .fill_back(fill_back),
    .back_blk (back_blk)
);

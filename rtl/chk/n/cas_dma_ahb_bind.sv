// ============================================================================
// cas_dma_ahb_bind.sv : binds the AHB5 master checker, build N only
// ============================================================================
bind cas_dma_ahb cas_dma_ahb_chk u_cas_dma_ahb_chk (
    .clk   (clk),
    .rst_in(rst),
    .haddr (m_ahb_haddr),
    .htrans(m_ahb_htrans),
    .hwrite(m_ahb_hwrite),
    .hready(m_ahb_hready),
    .hresp (m_ahb_hresp)
);

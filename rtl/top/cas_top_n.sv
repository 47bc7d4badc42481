// ============================================================================
// cas_top_n.sv : build N top, AHB5 DMA master
// ============================================================================
module cas_top_n (
    input  logic        clk,
    input  logic        rst_n,

    // Host AXI4 slave
    input  logic [3:0]  s_axi_awid,
    input  logic [31:0] s_axi_awaddr,
    input  logic [7:0]  s_axi_awlen,
    input  logic [2:0]  s_axi_awsize,
    input  logic [1:0]  s_axi_awburst,
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [31:0] s_axi_wdata,
    input  logic [3:0]  s_axi_wstrb,
    input  logic        s_axi_wlast,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    output logic [3:0]  s_axi_bid,
    output logic [1:0]  s_axi_bresp,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    input  logic [3:0]  s_axi_arid,
    input  logic [31:0] s_axi_araddr,
    input  logic [7:0]  s_axi_arlen,
    input  logic [2:0]  s_axi_arsize,
    input  logic [1:0]  s_axi_arburst,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    output logic [3:0]  s_axi_rid,
    output logic [31:0] s_axi_rdata,
    output logic [1:0]  s_axi_rresp,
    output logic        s_axi_rlast,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,

    // Interrupt lines
    input  logic [15:0] irq,

    // System master of the DMA and the instruction cache, AHB5 32-bit
    output logic [31:0] m_ahb_haddr,
    output logic [1:0]  m_ahb_htrans,
    output logic        m_ahb_hwrite,
    output logic [2:0]  m_ahb_hsize,
    output logic [2:0]  m_ahb_hburst,
    output logic [3:0]  m_ahb_hprot,
    output logic [31:0] m_ahb_hwdata,
    input  logic [31:0] m_ahb_hrdata,
    input  logic        m_ahb_hready,
    input  logic        m_ahb_hresp,

    // Status
    output logic        host_irq,
    output logic        halted,
    output logic        fault,
    output logic [31:0] fault_addr,
    output logic [31:0] fault_synd
);

  localparam bit BUILD_M = 1'b0;
  localparam int ROW_W   = cas_pkg::DTCM_ROW_W_N;

  // --------------------------------------------------------------------------
  // Block
  // --------------------------------------------------------------------------
  logic rst;

  assign rst = ~rst_n;

  cas_sysbus_if sys_bus ();

  cas_dsp #(
      .BUILD_M(BUILD_M),
      .ROW_W  (ROW_W)
  ) u_dsp (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .irq          (irq),
      .host_irq     (host_irq),
      .halted       (halted),
      .fault        (fault),
      .fault_addr   (fault_addr),
      .sys_bus      (sys_bus),
      .fault_synd   (fault_synd)
  );

  // --------------------------------------------------------------------------
  // System bus bridge
  // --------------------------------------------------------------------------
  cas_dma_ahb u_bridge (
      .clk           (clk),
      .rst           (rst),
      .sysbus        (sys_bus),
      .m_ahb_haddr   (m_ahb_haddr),
      .m_ahb_htrans  (m_ahb_htrans),
      .m_ahb_hwrite  (m_ahb_hwrite),
      .m_ahb_hsize   (m_ahb_hsize),
      .m_ahb_hburst  (m_ahb_hburst),
      .m_ahb_hprot   (m_ahb_hprot),
      .m_ahb_hwdata  (m_ahb_hwdata),
      .m_ahb_hrdata  (m_ahb_hrdata),
      .m_ahb_hready  (m_ahb_hready),
      .m_ahb_hresp   (m_ahb_hresp)
  );

endmodule

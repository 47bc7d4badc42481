// ============================================================================
// cas_dma_axi.sv : system-bus port to AXI4 64-bit master
// ============================================================================
module cas_dma_axi
  import cas_pkg::*;
(
    // The bridge holds no state, so the clock is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                            clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            rst,
           cas_sysbus_if.slave              sysbus,
    output logic               [SYS_ID_W-1:0] m_axi_awid,
    output logic               [ADDR_W-1:0] m_axi_awaddr,
    output logic               [       7:0] m_axi_awlen,
    output logic               [       2:0] m_axi_awsize,
    output logic               [       1:0] m_axi_awburst,
    output logic               [       2:0] m_axi_awprot,
    output logic                            m_axi_awvalid,
    input  logic                            m_axi_awready,
    output logic               [      63:0] m_axi_wdata,
    output logic               [       7:0] m_axi_wstrb,
    output logic                            m_axi_wlast,
    output logic                            m_axi_wvalid,
    input  logic                            m_axi_wready,
    input  logic               [SYS_ID_W-1:0] m_axi_bid,
    // Only bit 1 tells an error from OKAY and EXOKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [       1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            m_axi_bvalid,
    output logic                            m_axi_bready,
    output logic               [SYS_ID_W-1:0] m_axi_arid,
    output logic               [ADDR_W-1:0] m_axi_araddr,
    output logic               [       7:0] m_axi_arlen,
    output logic               [       2:0] m_axi_arsize,
    output logic               [       1:0] m_axi_arburst,
    output logic               [       2:0] m_axi_arprot,
    output logic                            m_axi_arvalid,
    input  logic                            m_axi_arready,
    input  logic               [SYS_ID_W-1:0] m_axi_rid,
    input  logic               [      63:0] m_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [       1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            m_axi_rlast,
    input  logic                            m_axi_rvalid,
    output logic                            m_axi_rready
);

  localparam logic [2:0] SIZE_64 = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // --------------------------------------------------------------------------
  // Read address and data
  // --------------------------------------------------------------------------
  assign m_axi_arid      = sysbus.ar_id;
  assign m_axi_araddr    = sysbus.ar_addr;
  assign m_axi_arlen     = 8'(sysbus.ar_len);
  assign m_axi_arsize    = SIZE_64;
  assign m_axi_arburst   = BURST_INCR;
  assign m_axi_arprot    = sysbus.ar_prot;
  assign m_axi_arvalid   = sysbus.ar_valid && !rst;
  assign sysbus.ar_ready = m_axi_arready && !rst;

  // Read data is never stalled, because a pool block is held for every burst
  assign m_axi_rready    = !rst;
  assign sysbus.r_valid  = m_axi_rvalid && !rst;
  assign sysbus.r_id     = m_axi_rid;
  assign sysbus.r_data   = m_axi_rdata;
  assign sysbus.r_last   = m_axi_rlast;
  assign sysbus.r_err    = m_axi_rresp[1];

  // --------------------------------------------------------------------------
  // Write address, data and response
  // --------------------------------------------------------------------------
  assign m_axi_awid      = sysbus.aw_id;
  assign m_axi_awaddr    = sysbus.aw_addr;
  assign m_axi_awlen     = 8'(sysbus.aw_len);
  assign m_axi_awsize    = SIZE_64;
  assign m_axi_awburst   = BURST_INCR;
  assign m_axi_awprot    = sysbus.aw_prot;
  assign m_axi_awvalid   = sysbus.aw_valid && !rst;
  assign sysbus.aw_ready = m_axi_awready && !rst;

  assign m_axi_wdata     = sysbus.w_data;
  assign m_axi_wstrb     = 8'hFF;
  assign m_axi_wlast     = sysbus.w_last;
  assign m_axi_wvalid    = sysbus.w_valid && !rst;
  assign sysbus.w_ready  = m_axi_wready && !rst;

  assign m_axi_bready    = !rst;
  assign sysbus.b_valid  = m_axi_bvalid && !rst;
  assign sysbus.b_id     = m_axi_bid;
  assign sysbus.b_err    = m_axi_bresp[1];

  // The engine counts a burst as pending until its last beat or response,
  // so the bridge holds nothing of its own
  assign sysbus.held     = 1'b0;

endmodule

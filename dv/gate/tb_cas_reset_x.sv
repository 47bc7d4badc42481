// ============================================================================
// tb_cas_reset_x.sv : control outputs known after reset from X
// ============================================================================
`timescale 1ns / 1ps

module tb_cas_reset_x;

  localparam int HALF_PERIOD  = 5;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 64;

  logic clk;
  logic rst_n;

  // --------------------------------------------------------------------------
  // Host port, idle
  // --------------------------------------------------------------------------
  logic        s_axi_awready;
  logic        s_axi_wready;
  logic [ 3:0] s_axi_bid;
  logic [ 1:0] s_axi_bresp;
  logic        s_axi_bvalid;
  logic        s_axi_arready;
  logic [ 3:0] s_axi_rid;
  logic [31:0] s_axi_rdata;
  logic [ 1:0] s_axi_rresp;
  logic        s_axi_rlast;
  logic        s_axi_rvalid;

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  logic        host_irq;
  logic        halted;
  logic        fault;
  logic [31:0] fault_addr;
  logic [31:0] fault_synd;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
`ifdef CAS_TB_BUILD_N
  logic [31:0] m_ahb_haddr;
  logic [ 1:0] m_ahb_htrans;
  logic        m_ahb_hwrite;
  logic [ 2:0] m_ahb_hsize;
  logic [ 2:0] m_ahb_hburst;
  logic [ 3:0] m_ahb_hprot;
  logic [31:0] m_ahb_hwdata;

  cas_top_n dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   ('0),
      .s_axi_awaddr ('0),
      .s_axi_awlen  ('0),
      .s_axi_awsize ('0),
      .s_axi_awburst('0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  ('0),
      .s_axi_wstrb  ('0),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (1'b1),
      .s_axi_arid   ('0),
      .s_axi_araddr ('0),
      .s_axi_arlen  ('0),
      .s_axi_arsize ('0),
      .s_axi_arburst('0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (1'b1),
      .irq          ('0),
      .m_ahb_haddr  (m_ahb_haddr),
      .m_ahb_htrans (m_ahb_htrans),
      .m_ahb_hwrite (m_ahb_hwrite),
      .m_ahb_hsize  (m_ahb_hsize),
      .m_ahb_hburst (m_ahb_hburst),
      .m_ahb_hprot  (m_ahb_hprot),
      .m_ahb_hwdata (m_ahb_hwdata),
      .m_ahb_hrdata ('0),
      .m_ahb_hready (1'b1),
      .m_ahb_hresp  (1'b0),
      .host_irq     (host_irq),
      .halted       (halted),
      .fault        (fault),
      .fault_addr   (fault_addr),
      .fault_synd   (fault_synd)
  );

  // HTRANS is the transfer valid of the AHB5 master
  wire [1:0] master_controls = m_ahb_htrans;
`else
  logic [ 2:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic [ 2:0] m_axi_awprot;
  logic        m_axi_awvalid;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_bready;
  logic [ 2:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic [ 2:0] m_axi_arprot;
  logic        m_axi_arvalid;
  logic        m_axi_rready;

  cas_top_m dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   ('0),
      .s_axi_awaddr ('0),
      .s_axi_awlen  ('0),
      .s_axi_awsize ('0),
      .s_axi_awburst('0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  ('0),
      .s_axi_wstrb  ('0),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (1'b1),
      .s_axi_arid   ('0),
      .s_axi_araddr ('0),
      .s_axi_arlen  ('0),
      .s_axi_arsize ('0),
      .s_axi_arburst('0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (1'b1),
      .irq          ('0),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b1),
      .m_axi_bid    ('0),
      .m_axi_bresp  ('0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid    ('0),
      .m_axi_rdata  ('0),
      .m_axi_rresp  ('0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .host_irq     (host_irq),
      .halted       (halted),
      .fault        (fault),
      .fault_addr   (fault_addr),
      .fault_synd   (fault_synd)
  );

  wire [4:0] master_controls = {
    m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready
  };
`endif

  wire [4:0] slave_controls = {s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid};

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int errors;

  task automatic check_known(string name, logic [63:0] value, int cycle);
    if ($isunknown(value)) begin
      errors++;
      if (errors < 20) $error("%s is %b in cycle %0d after reset", name, value, cycle);
    end
  endtask

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("host_irq", 64'(host_irq), cycle);
      check_known("halted", 64'(halted), cycle);
      check_known("fault", 64'(fault), cycle);
      check_known("fault_addr", 64'(fault_addr), cycle);
      check_known("fault_synd", 64'(fault_synd), cycle);
      check_known("host port valids and readies", 64'(slave_controls), cycle);
      check_known("system master valids and readies", 64'(master_controls), cycle);
    end
    if (errors == 0) begin
      $display("TEST PASSED: reset_x, %0d cycles checked", CHECK_CYCLES);
    end else begin
      $display("TEST FAILED: reset_x, %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule

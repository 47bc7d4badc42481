// ============================================================================
// tb_cas_top.sv : top-level testbench of builds M and N
// ============================================================================
`timescale 1ns / 1ps

module tb_cas_top;
  import cas_isa_pkg::*;
  import cas_tb_pkg::*;

`ifdef CAS_TB_BUILD_N
  localparam bit BUILD_M = 1'b0;
`else
  localparam bit BUILD_M = 1'b1;
`endif
  localparam int HALF_PERIOD = 5;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  cas_tb_ctl_if ctl ();
  cas_tb_axi_if axi (.clk(ctl.clk));

  // --------------------------------------------------------------------------
  // DMA master tied to an idle slave
  // --------------------------------------------------------------------------
  logic [ 1:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic        m_axi_awvalid;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_bready;
  logic [ 1:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic        m_axi_arvalid;
  logic        m_axi_rready;
  logic [31:0] m_ahb_haddr;
  logic [ 1:0] m_ahb_htrans;
  logic        m_ahb_hwrite;
  logic [ 2:0] m_ahb_hsize;
  logic [ 2:0] m_ahb_hburst;
  logic [ 3:0] m_ahb_hprot;
  logic [31:0] m_ahb_hwdata;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
`ifdef CAS_TB_BUILD_N
  cas_top_n dut (
      .clk          (ctl.clk),
      .rst_n        (ctl.rst_n),
      .s_axi_awid   (axi.awid),
      .s_axi_awaddr (axi.awaddr),
      .s_axi_awlen  (axi.awlen),
      .s_axi_awsize (axi.awsize),
      .s_axi_awburst(axi.awburst),
      .s_axi_awvalid(axi.awvalid),
      .s_axi_awready(axi.awready),
      .s_axi_wdata  (axi.wdata),
      .s_axi_wstrb  (axi.wstrb),
      .s_axi_wlast  (axi.wlast),
      .s_axi_wvalid (axi.wvalid),
      .s_axi_wready (axi.wready),
      .s_axi_bid    (axi.bid),
      .s_axi_bresp  (axi.bresp),
      .s_axi_bvalid (axi.bvalid),
      .s_axi_bready (axi.bready),
      .s_axi_arid   (axi.arid),
      .s_axi_araddr (axi.araddr),
      .s_axi_arlen  (axi.arlen),
      .s_axi_arsize (axi.arsize),
      .s_axi_arburst(axi.arburst),
      .s_axi_arvalid(axi.arvalid),
      .s_axi_arready(axi.arready),
      .s_axi_rid    (axi.rid),
      .s_axi_rdata  (axi.rdata),
      .s_axi_rresp  (axi.rresp),
      .s_axi_rlast  (axi.rlast),
      .s_axi_rvalid (axi.rvalid),
      .s_axi_rready (axi.rready),
      .irq          (ctl.irq),
      .m_ahb_haddr  (m_ahb_haddr),
      .m_ahb_htrans (m_ahb_htrans),
      .m_ahb_hwrite (m_ahb_hwrite),
      .m_ahb_hsize  (m_ahb_hsize),
      .m_ahb_hburst (m_ahb_hburst),
      .m_ahb_hprot  (m_ahb_hprot),
      .m_ahb_hwdata (m_ahb_hwdata),
      .m_ahb_hrdata (32'd0),
      .m_ahb_hready (1'b1),
      .m_ahb_hresp  (1'b0),
      .host_irq     (ctl.host_irq),
      .halted       (ctl.halted),
      .fault        (ctl.fault),
      .fault_addr   (ctl.fault_addr),
      .fault_synd   (ctl.fault_synd)
  );
`else
  cas_top_m dut (
      .clk          (ctl.clk),
      .rst_n        (ctl.rst_n),
      .s_axi_awid   (axi.awid),
      .s_axi_awaddr (axi.awaddr),
      .s_axi_awlen  (axi.awlen),
      .s_axi_awsize (axi.awsize),
      .s_axi_awburst(axi.awburst),
      .s_axi_awvalid(axi.awvalid),
      .s_axi_awready(axi.awready),
      .s_axi_wdata  (axi.wdata),
      .s_axi_wstrb  (axi.wstrb),
      .s_axi_wlast  (axi.wlast),
      .s_axi_wvalid (axi.wvalid),
      .s_axi_wready (axi.wready),
      .s_axi_bid    (axi.bid),
      .s_axi_bresp  (axi.bresp),
      .s_axi_bvalid (axi.bvalid),
      .s_axi_bready (axi.bready),
      .s_axi_arid   (axi.arid),
      .s_axi_araddr (axi.araddr),
      .s_axi_arlen  (axi.arlen),
      .s_axi_arsize (axi.arsize),
      .s_axi_arburst(axi.arburst),
      .s_axi_arvalid(axi.arvalid),
      .s_axi_arready(axi.arready),
      .s_axi_rid    (axi.rid),
      .s_axi_rdata  (axi.rdata),
      .s_axi_rresp  (axi.rresp),
      .s_axi_rlast  (axi.rlast),
      .s_axi_rvalid (axi.rvalid),
      .s_axi_rready (axi.rready),
      .irq          (ctl.irq),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b1),
      .m_axi_bid    (2'd0),
      .m_axi_bresp  (2'd0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid    (2'd0),
      .m_axi_rdata  (64'd0),
      .m_axi_rresp  (2'd0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .host_irq     (ctl.host_irq),
      .halted       (ctl.halted),
      .fault        (ctl.fault),
      .fault_addr   (ctl.fault_addr),
      .fault_synd   (ctl.fault_synd)
  );
`endif

  cas_pkg::trace_t trace;
  assign trace          = dut.u_dsp.u_core.trace;
  assign ctl.arb_wait   = dut.u_dsp.u_dtcm.wait_cycles;
  assign ctl.arb_urgent = dut.u_dsp.u_dtcm.urgent;

  // --------------------------------------------------------------------------
  // Clock, cycle count and monitors
  // --------------------------------------------------------------------------
  cas_env env;
  int     port_errors;

  initial port_errors = 0;

  initial begin
    ctl.clk = 1'b0;
    forever #(HALF_PERIOD) ctl.clk = !ctl.clk;
  end

  initial ctl.cycle = 0;
  always @(posedge ctl.clk) ctl.cycle <= ctl.cycle + 1;

  // Trace and port rules are judged at the falling edge. The ready check
  // starts one edge into reset because rst_n is synchronous.
  logic dma_busy;
`ifdef CAS_TB_BUILD_N
  assign dma_busy = (m_ahb_htrans !== 2'b00);
`else
  assign dma_busy = (m_axi_awvalid !== 1'b0) || (m_axi_wvalid !== 1'b0) || (m_axi_arvalid !== 1'b0);
`endif

  logic reset_taken;
  always @(posedge ctl.clk) reset_taken <= !ctl.rst_n;

  always @(negedge ctl.clk) begin
    if (env != null && ctl.rst_n === 1'b1) env.sb.sample(trace);
    if (reset_taken === 1'b1 && ctl.rst_n === 1'b0 && (axi.awready || axi.wready || axi.arready))
    begin
      port_errors++;
      if (port_errors < 5) $display("[ERROR] host port ready while rst_n is low");
    end
    if (ctl.rst_n === 1'b1 && dma_busy) begin
      port_errors++;
      if (port_errors < 5) $display("[ERROR] DMA master is not idle");
    end
  end

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  // A failure ends the run with $finish, not $fatal, so that the simulator
  // still writes the coverage file of the failing test.
  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $finish;
  endfunction

  initial begin
    string name;
    int seed;
    bit known;
    cas_mem_tests tests;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ctl.irq   = '0;
    ctl.rst_n = 1'b0;
    axi.idle();
    env = new(ctl, axi, BUILD_M, seed);
    tests = new(env, seed);
    env.sb.verbose = $test$plusargs("verbose");
    env.block_reset();
    $display("test %s, seed %0d", name, seed);
    tests.run_test(name, known);
    if (!known) begin
      fail($sformatf("no test named %s", name));
    end else begin
      if (env.coverage.samples == 0) env.error("no bundle was traced");
      if (env.total_errors() + port_errors == 0 && env.checks > 0) begin
        $display("TEST PASSED: %s, %0d checks, %0d bundles traced", name, env.checks,
                 env.coverage.samples);
        $finish;
      end else begin
        fail($sformatf(
             "%s, %0d errors in %0d checks", name, env.total_errors() + port_errors, env.checks));
      end
    end
  end

  initial begin
    repeat (int'(WATCHDOG_CYCLES)) @(posedge ctl.clk);
    fail($sformatf("cycle watchdog after %0d cycles", WATCHDOG_CYCLES));
  end
endmodule

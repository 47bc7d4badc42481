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
  cas_tb_dma_if dma (.clk(ctl.clk));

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
      .m_ahb_haddr  (dma.haddr),
      .m_ahb_htrans (dma.htrans),
      .m_ahb_hwrite (dma.hwrite),
      .m_ahb_hsize  (dma.hsize),
      .m_ahb_hburst (dma.hburst),
      .m_ahb_hprot  (dma.hprot),
      .m_ahb_hwdata (dma.hwdata),
      .m_ahb_hrdata (dma.hrdata),
      .m_ahb_hready (dma.hready),
      .m_ahb_hresp  (dma.hresp),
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
      .m_axi_awid   (dma.awid),
      .m_axi_awaddr (dma.awaddr),
      .m_axi_awlen  (dma.awlen),
      .m_axi_awsize (dma.awsize),
      .m_axi_awburst(dma.awburst),
      .m_axi_awvalid(dma.awvalid),
      .m_axi_awready(dma.awready),
      .m_axi_wdata  (dma.wdata),
      .m_axi_wstrb  (dma.wstrb),
      .m_axi_wlast  (dma.wlast),
      .m_axi_wvalid (dma.wvalid),
      .m_axi_wready (dma.wready),
      .m_axi_bid    (dma.bid),
      .m_axi_bresp  (dma.bresp),
      .m_axi_bvalid (dma.bvalid),
      .m_axi_bready (dma.bready),
      .m_axi_arid   (dma.arid),
      .m_axi_araddr (dma.araddr),
      .m_axi_arlen  (dma.arlen),
      .m_axi_arsize (dma.arsize),
      .m_axi_arburst(dma.arburst),
      .m_axi_arvalid(dma.arvalid),
      .m_axi_arready(dma.arready),
      .m_axi_rid    (dma.rid),
      .m_axi_rdata  (dma.rdata),
      .m_axi_rresp  (dma.rresp),
      .m_axi_rlast  (dma.rlast),
      .m_axi_rvalid (dma.rvalid),
      .m_axi_rready (dma.rready),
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
  // starts one edge into reset because rst_n is synchronous. The DMA master
  // must stay idle in every test that starts no channel.
  logic dma_busy;
`ifdef CAS_TB_BUILD_N
  assign dma_busy = (dma.htrans !== 2'b00);
`else
  assign dma_busy = (dma.awvalid !== 1'b0) || (dma.wvalid !== 1'b0) || (dma.arvalid !== 1'b0);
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
    if (ctl.rst_n === 1'b1 && dma_busy && env != null && !env.dma_used) begin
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
    cas_dma_tests tests;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ctl.irq   = '0;
    ctl.rst_n = 1'b0;
    axi.idle();
    dma.idle();
    env = new(ctl, axi, dma, BUILD_M, seed);
    fork
      env.sysmem.run(BUILD_M);
    join_none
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

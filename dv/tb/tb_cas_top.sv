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
  cas_pkg::trace_t trace;
  logic            dma_busy;

  cas_tb_dut #(
      .HALF_PERIOD(HALF_PERIOD)
  ) u_dut (
      .ctl     (ctl),
      .axi     (axi),
      .dma     (dma),
      .trace   (trace),
      .dma_busy(dma_busy)
  );

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  cas_env env;
  int     port_errors;

  initial port_errors = 0;

  // Trace and port rules are judged at the falling edge. The ready check
  // starts one edge into reset because rst_n is synchronous. The DMA master
  // must stay idle in every test that starts no channel.
  logic reset_taken;
  always @(posedge ctl.clk) reset_taken <= !ctl.rst_n;

  always @(negedge ctl.clk) begin
    if (env != null && ctl.rst_n === 1'b1) begin
      env.sb.now = ctl.cycle;
      env.sb.sample(trace);
    end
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
    cas_icache_tests tests;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ctl.irq   = '0;
    ctl.flip_req = 1'b0;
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
`ifndef CAS_TB_GATE
      if (env.coverage.samples == 0) env.error("no bundle was traced");
`endif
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

// ============================================================================
// tb_kernels.sv : firmware kernels on the top level of a build
// ============================================================================
`timescale 1ns / 1ps

module tb_kernels;
  import cas_isa_pkg::*;
  import cas_tb_pkg::*;

`ifdef CAS_TB_BUILD_N
  localparam bit BUILD_M = 1'b0;
`else
  localparam bit BUILD_M = 1'b1;
`endif

  localparam int HALF_PERIOD = 5;

  // Host load area and chunk stride, clear of every kernel's area
  localparam logic [31:0] LOAD_BASE   = 32'h0000_9000;
  localparam int          LOAD_STRIDE = 64;

`include "cas_kernel_harness.svh"

  // --------------------------------------------------------------------------
  // Host load
  // --------------------------------------------------------------------------
  cas_mem_tests mem;
  bit           under_load;

  function automatic void start_load(int seed);
    mem        = new(env, seed);
    under_load = $test$plusargs("load");
  endfunction

  function automatic void announce(string kernel, string cases);
    string load = "";
    if (under_load) load = ", host load on the DTCM";
    $display("%s, build %s, %s%s", kernel, BUILD_M ? "M" : "N", cases, load);
  endfunction

  // Runs a program to its end bundle, beside the host load under +load
  task automatic run_program(string name, cas_prog prog, int cycles, output bit reached);
    if (under_load) begin
      mem.run_under_load(prog, LOAD_BASE, LOAD_STRIDE, 1'b0, cycles, reached);
    end else begin
      env.load_program(prog);
      env.run(prog, cycles, reached);
    end
    env.sb.drain();
    if (!reached) env.error($sformatf("%s: the kernel did not reach its end bundle", name));
  endtask

  // --------------------------------------------------------------------------
  // Kernels
  // --------------------------------------------------------------------------
  // Each kernel is placed in a generate block of its own, which scopes its
  // package import, because the kernel packages share names.
`ifndef CAS_TB_BUILD_N
  if (1) begin : turbo
`include "cas_turbo_kernel.svh"
  end

  if (1) begin : decode
`include "cas_turbo_decode_kernel.svh"
  end
`endif

  if (1) begin : viterbi
`include "cas_viterbi_kernel.svh"
  end

  if (1) begin : fft
`include "cas_fft_kernel.svh"
  end

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    string kernel;
    string title;
    int    seed;
    if (!$value$plusargs("kernel=%s", kernel)) kernel = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;

    // The Viterbi kernel runs without the ready check during reset
    watchdog_cycles  = kernel == "turbo" ? 3_000_000 : 2_000_000;
    host_reset_check = kernel != "viterbi";

    ctl.irq   = '0;
    ctl.rst_n = 1'b0;
    axi.idle();
    dma.idle();
    env = new(ctl, axi, dma, BUILD_M, seed);
    env.sb.verbose = $test$plusargs("verbose");

    case (kernel)
`ifndef CAS_TB_BUILD_N
      "turbo":        turbo.run(seed, title);
      "turbo_decode": decode.run(seed, title);
`endif
      "viterbi": viterbi.run(seed, title);
      "fft":     fft.run(seed, title);
      default: begin
        title = $sformatf("kernel '%s'", kernel);
        fail($sformatf("no %s in build %s", title, BUILD_M ? "M" : "N"));
      end
    endcase

    if (env.coverage.samples == 0) env.error("no bundle was traced");
    if (env.total_errors() + port_errors == 0 && env.checks > 0) begin
      $display("TEST PASSED: %s, %0d checks, %0d bundles traced", title, env.checks,
               env.coverage.samples);
      $finish;
    end else begin
      fail($sformatf("%s, %0d errors in %0d checks", title, env.total_errors() + port_errors,
                     env.checks));
    end
  end
endmodule

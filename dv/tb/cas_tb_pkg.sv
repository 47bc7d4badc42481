// ============================================================================
// cas_tb_pkg.sv : top-level bench classes
// ============================================================================
`timescale 1ns / 1ps

package cas_tb_pkg;
  import cas_isa_pkg::*;

  `include "cas_tb_host.svh"
  `include "cas_tb_sysmem.svh"
  `include "cas_tb_coverage.svh"
  `include "cas_tb_scoreboard.svh"
  `include "cas_tb_env.svh"
  `include "cas_tb_fill.svh"
  `include "cas_tb_tests.svh"
  `include "cas_tb_tests_mem.svh"
  `include "cas_tb_tests_dma.svh"
  `include "cas_tb_tests_irq.svh"
  `include "cas_tb_tests_loop.svh"
  `include "cas_tb_tests_arb.svh"
  `include "cas_tb_tests_debug.svh"
  `include "cas_tb_tests_viterbi.svh"
  `include "cas_tb_tests_fft.svh"
  `include "cas_tb_tests_qpp.svh"
  `include "cas_tb_tests_refusal.svh"
  `include "cas_tb_tests_ecc.svh"
  `include "cas_tb_tests_icache.svh"

endpackage

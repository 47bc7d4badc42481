// ============================================================================
// tb_viterbi_kernel.sv : tail-biting Viterbi kernel on the top level
// ============================================================================
`timescale 1ns / 1ps

module tb_viterbi_kernel;
  import cas_isa_pkg::*;
  import cas_tb_pkg::*;
  import cas_viterbi_pkg::*;

`ifdef CAS_TB_BUILD_N
  localparam bit BUILD_M = 1'b0;
`else
  localparam bit BUILD_M = 1'b1;
`endif

  localparam int    HALF_PERIOD     = 5;
  localparam int    WATCHDOG_CYCLES = 2_000_000;
  localparam int    RUN_CYCLES      = 20_000;
  localparam string CASES           = "dv/cases/viterbi/";

  // Host load area and chunk stride, clear of the kernel's area
  localparam logic [31:0] LOAD_BASE   = 32'h0000_9000;
  localparam int          LOAD_STRIDE = 64;

  localparam bit HOST_RESET_CHECK = 1'b0;

`include "cas_kernel_harness.svh"

  cas_mem_tests mem;
  bit           under_load;

  // --------------------------------------------------------------------------
  // One block
  // --------------------------------------------------------------------------
  longint acs_cycles;
  longint acs_steps;
  longint decode_cycles;
  longint decode_bits;

  task automatic run_block(string name, cas_viterbi_block block);
    cas_prog          prog;
    bit               reached;
    logic      [31:0] decisions[$];
    logic      [31:0] out_words[$];
    logic      [31:0] stamps   [$];
    logic      [31:0] best;
    longint           loop_cycles;
    longint           whole_cycles;
    env.block_reset();
    prog = kernel_program(block);
    env.load_data(SOFT_BASE, block.soft_words);
    if (under_load) begin
      mem.run_under_load(prog, LOAD_BASE, LOAD_STRIDE, 1'b0, RUN_CYCLES, reached);
    end else begin
      env.load_program(prog);
      env.run(prog, RUN_CYCLES, reached);
    end
    env.sb.drain();
    if (!reached) begin
      env.error($sformatf("%s: the kernel did not reach its end bundle", name));
      return;
    end

    env.host.read_words(DEC_BASE, 2 * block.size, decisions);
    env.host.read_words(OUT_BASE, (block.size + 3) / 4, out_words);
    env.errors += check_block(name, block, decisions, out_words, env.checks);

    // Cycles from CYCLE reads: ACS loop (stalls included) and the whole decode
    env.host.read_words(TIME_BASE, 4, stamps);
    env.host.peek(BEST_ADDR, best);
    loop_cycles = longint'(stamps[2] - stamps[1]) - ACS_OVERHEAD;
    whole_cycles = longint'(stamps[3] - stamps[0]);
    acs_cycles += loop_cycles;
    acs_steps += block.steps();
    decode_cycles += whole_cycles;
    decode_bits += block.size;
    $display("%s: best state %0d, %0d cycles for %0d steps (%0.3f a step), %0d cycles for %0d bits (%0.2f a bit), %0d cycles from RESUME to the halt",
             name, best, loop_cycles, block.steps(), real'(loop_cycles) / real'(block.steps()),
             whole_cycles, block.size, real'(whole_cycles) / real'(block.size), env.run_cycles);
    env.checks++;
    if (loop_cycles < 4 * block.steps() || whole_cycles <= loop_cycles) begin
      env.error($sformatf("%s: CYCLE stamps %0d %0d %0d %0d are not in order of the kernel", name,
                          stamps[0], stamps[1], stamps[2], stamps[3]));
    end

    // Registers and the kernel's DTCM area against the ISA model
    env.compare_state(32'h0, AREA_END);
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    string            set;
    string            reason;
    int               seed;
    cas_viterbi_block blocks[$];
    real              per_step;
    if (!$value$plusargs("cases=%s", set)) set = "mpdcch";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ctl.irq   = '0;
    ctl.rst_n = 1'b0;
    axi.idle();
    dma.idle();
    env = new(ctl, axi, dma, BUILD_M, seed);
    env.sb.verbose = $test$plusargs("verbose");
    mem = new(env, seed);
    under_load = $test$plusargs("load");
    if (under_load) begin
      $display("Viterbi kernel, build %s, %s blocks, host load on the DTCM", BUILD_M ? "M" : "N",
               set);
    end else begin
      $display("Viterbi kernel, build %s, %s blocks", BUILD_M ? "M" : "N", set);
    end

    reason = read_blocks({CASES, set, ".hex"}, blocks);
    if (reason != "") fail(reason);
    acs_cycles = 0;
    acs_steps = 0;
    decode_cycles = 0;
    decode_bits = 0;
    foreach (blocks[index]) run_block($sformatf("%s block %0d", set, index), blocks[index]);

    // Figures over the set. The schedule's four cycles a step is reported
    // and not required, so a slower loop fails no test.
    per_step = acs_steps > 0 ? real'(acs_cycles) / real'(acs_steps) : 0.0;
    $display("Viterbi kernel: %0.3f cycles a trellis step in the ACS loop (schedule %0.1f), %0.2f cycles a decoded bit, over %0d blocks",
             per_step, SCHEDULE_CYCLES_PER_STEP,
             decode_bits > 0 ? real'(decode_cycles) / real'(decode_bits) : 0.0, blocks.size());
    if (per_step > SCHEDULE_CYCLES_PER_STEP) begin
      $display("NOTE: the ACS loop takes %0.3f cycles a step, above the schedule of %0.1f", per_step,
               SCHEDULE_CYCLES_PER_STEP);
    end

    if (env.coverage.samples == 0) env.error("no bundle was traced");
    if (env.total_errors() + port_errors == 0 && env.checks > 0) begin
      $display("TEST PASSED: Viterbi kernel, %s blocks, %0d checks, %0d bundles traced", set,
               env.checks, env.coverage.samples);
      $finish;
    end else begin
      fail($sformatf(
           "Viterbi kernel, %s blocks, %0d errors in %0d checks",
           set,
           env.total_errors() + port_errors,
           env.checks
           ));
    end
  end
endmodule

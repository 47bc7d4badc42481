// ============================================================================
// tb_turbo_kernel.sv : turbo half-iteration kernel on the top level
// ============================================================================
`timescale 1ns / 1ps

module tb_turbo_kernel;
  import cas_isa_pkg::*;
  import cas_tb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int RUN_CYCLES = 100_000;
  localparam int FRAME_BITS = 1024;
  localparam real TARGET_CYCLES_PER_BIT = 2.5;
  localparam string CASES = "dv/cases/turbo/";

  // Cycle counts written by the kernel (its DTCM layout)
  localparam logic [31:0] TIME_ADDR = 32'h0000_0140;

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
  // starts one edge into reset because rst_n is synchronous.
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
  // Failure
  // --------------------------------------------------------------------------
  // A failure ends the run with $finish, not $fatal, so that the simulator
  // still writes the coverage file of the failing test.
  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $finish;
  endfunction

  // --------------------------------------------------------------------------
  // Case files
  // --------------------------------------------------------------------------
  // Reads the hex values of a file, skipping comment lines
  function automatic void read_values(string path, int per_line, output logic [31:0] values[$]);
    int           handle;
    string        line;
    logic  [31:0] first;
    logic  [31:0] second;
    values.delete();
    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        handle
    )) begin
      line = "";
      void'($fgets(line, handle));
      if (line.len() < 8 || line.substr(0, 1) == "//") continue;
      if (per_line == 1 && $sscanf(line, "%h", first) == 1) begin
        values.push_back(first);
      end else if (per_line == 2 && $sscanf(line, "%h %h", first, second) == 2) begin
        values.push_back(first);
        values.push_back(second);
      end else begin
        fail($sformatf("unparsed line in %s: %s", path, line));
        break;
      end
    end
    $fclose(handle);
  endfunction

  // Kernel program, checked against the instruction table
  function automatic cas_prog kernel_program();
    cas_prog        prog = new();
    logic    [31:0] words        [$];
    insn_t          entry;
    read_values({CASES, "kernel_k1024.hex"}, 1, words);
    if (words.size() == 0) fail("empty kernel");
    foreach (words[index]) begin
      if (!cas_isa_table::lookup(words[index][30:28], words[index][27:22], entry)) begin
        env.error($sformatf(
                  "kernel syllable %0d (%08h) is not in the instruction table", index, words[index]
                  ));
      end
      if (index == words.size() - 1) prog.label("end");
      prog.words.push_back(words[index]);
    end
    return prog;
  endfunction

  // DTCM image in runs of consecutive words
  task automatic load_image(string path);
    logic [31:0] pairs[$];
    logic [31:0] run[$];
    logic [31:0] run_start;
    read_values(path, 2, pairs);
    for (int index = 0; index < pairs.size(); index += 2) begin
      if (run.size() > 0 && pairs[index] != run_start + 32'(4 * run.size())) begin
        env.load_data(run_start, run);
        run.delete();
      end
      if (run.size() == 0) run_start = pairs[index];
      run.push_back(pairs[index+1]);
    end
    if (run.size() > 0) env.load_data(run_start, run);
  endtask

  // Words the fixed-point model expects after the half-iteration
  task automatic check_results(string path);
    logic [31:0] pairs     [$];
    logic [31:0] value;
    int          wrong = 0;
    read_values(path, 2, pairs);
    if (pairs.size() == 0) env.error($sformatf("no expected words in %s", path));
    for (int index = 0; index < pairs.size(); index += 2) begin
      env.host.peek(pairs[index], value);
      env.checks++;
      if (value !== pairs[index+1]) begin
        wrong++;
        if (wrong <= 8) begin
          env.error(
              $sformatf(
              "DTCM %08h: read %08h, fixed-point model %08h", pairs[index], value, pairs[index+1]));
        end
      end
    end
    $display("turbo kernel: %0d of %0d result words match the fixed-point model",
             pairs.size() / 2 - wrong, pairs.size() / 2);
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    string          name;
    int             seed;
    cas_prog        prog;
    logic    [31:0] start_cycle;
    logic    [31:0] end_cycle;
    real            per_bit;
    bit             reached;
    if (!$value$plusargs("case=%s", name)) name = "nominal";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ctl.irq   = '0;
    ctl.rst_n = 1'b0;
    axi.idle();
    dma.idle();
    env = new(ctl, axi, dma, 1'b1, seed);
    env.sb.verbose = $test$plusargs("verbose");
    env.block_reset();
    $display("turbo kernel, case %s, seed %0d", name, seed);

    prog = kernel_program();
    load_image({CASES, "k1024_", name, "_dtcm.hex"});
    env.load_program(prog);
    env.run(prog, RUN_CYCLES, reached);
    env.sb.drain();
    if (!reached) env.error("the kernel did not reach its end bundle");
    check_results({CASES, "k1024_", name, "_expected.hex"});

    // Cycles from RESUME to the halt at the end bundle, stalls included
    env.host.peek(TIME_ADDR, start_cycle);
    env.host.peek(TIME_ADDR + 32'd4, end_cycle);
    per_bit = real'(env.run_cycles) / real'(FRAME_BITS);
    $display("turbo kernel: %0d cycles for %0d bits, %0.3f cycles a bit (target %0.2f)",
             env.run_cycles, FRAME_BITS, per_bit, TARGET_CYCLES_PER_BIT);
    $display("turbo kernel: CYCLE read %0d at the first bundle and %0d at the last", start_cycle,
             end_cycle);
    env.checks++;
    if (env.run_cycles == 0 || per_bit > TARGET_CYCLES_PER_BIT) begin
      env.error($sformatf(
                "%0.3f cycles a bit misses the target of %0.2f", per_bit, TARGET_CYCLES_PER_BIT));
    end

    // Registers and the whole DTCM against the ISA model
    if (reached) env.compare_state(32'h0, env.model.dtcm_size);

    if (env.coverage.samples == 0) env.error("no bundle was traced");
    if (env.total_errors() + port_errors == 0 && env.checks > 0) begin
      $display("TEST PASSED: turbo kernel %s, %0d checks, %0d bundles traced", name, env.checks,
               env.coverage.samples);
      $finish;
    end else begin
      fail($sformatf(
           "turbo kernel %s, %0d errors in %0d checks",
           name,
           env.total_errors() + port_errors,
           env.checks
           ));
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge ctl.clk);
    fail($sformatf("cycle watchdog after %0d cycles", WATCHDOG_CYCLES));
  end
endmodule

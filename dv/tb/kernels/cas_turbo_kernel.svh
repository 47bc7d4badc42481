// ============================================================================
// cas_turbo_kernel.svh : turbo half-iteration kernel on the top level
// ============================================================================
localparam int    RUN_CYCLES            = 100_000;
localparam int    FRAME_BITS            = 1024;
localparam real   TARGET_CYCLES_PER_BIT = 2.5;
localparam string CASES                 = "dv/cases/turbo/";

// Cycle counts written by the kernel (its DTCM layout)
localparam logic [31:0] TIME_ADDR = 32'h0000_0140;

// ----------------------------------------------------------------------------
// Case files
// ----------------------------------------------------------------------------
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

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
task automatic run(int seed, output string title);
  string          name;
  cas_prog        prog;
  logic    [31:0] start_cycle;
  logic    [31:0] end_cycle;
  real            per_bit;
  bit             reached;
  if (!$value$plusargs("case=%s", name)) name = "nominal";
  title = {"turbo kernel ", name};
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
endtask

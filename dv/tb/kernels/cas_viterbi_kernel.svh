// ============================================================================
// cas_viterbi_kernel.svh : tail-biting Viterbi kernel on the top level
// ============================================================================
import cas_viterbi_pkg::*;

localparam int    RUN_CYCLES = 20_000;
localparam string CASES      = "dv/cases/viterbi/";

// ----------------------------------------------------------------------------
// One block
// ----------------------------------------------------------------------------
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
  run_program(name, prog, RUN_CYCLES, reached);
  if (!reached) return;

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

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
task automatic run(int seed, output string title);
  string            set;
  string            reason;
  cas_viterbi_block blocks[$];
  real              per_step;
  if (!$value$plusargs("cases=%s", set)) set = "mpdcch";
  title = {"Viterbi kernel, ", set, " blocks"};
  start_load(seed);
  announce("Viterbi kernel", {set, " blocks"});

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
endtask

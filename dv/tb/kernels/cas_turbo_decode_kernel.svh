// ============================================================================
// cas_turbo_decode_kernel.svh : whole turbo decode kernel on the top level
// ============================================================================
import cas_turbo_decode_pkg::*;

localparam int RUN_CYCLES = 400_000;

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
// Words of a case file against the DTCM, read back in runs of consecutive
// words. Returns the number that differ.
task automatic check_words(string name, string path, string what, output int wrong);
  logic [31:0] pairs[$];
  logic [31:0] run_start;
  int          run_first;
  wrong = 0;
  read_values(path, 2, pairs);
  if (pairs.size() == 0) env.error($sformatf("%s: no words in %s", name, path));
  run_first = 0;
  while (run_first < pairs.size()) begin
    logic [31:0] words[$];
    int          count = 1;
    run_start = pairs[run_first];
    while (run_first + 2 * count < pairs.size() &&
           pairs[run_first+2*count] == run_start + 32'(4 * count) && count < 256) begin
      count++;
    end
    env.host.read_words(run_start, count, words);
    foreach (words[index]) begin
      logic [31:0] expected = pairs[run_first+2*index+1];
      env.checks++;
      if (words[index] !== expected) begin
        wrong++;
        if (wrong <= 8) begin
          env.error($sformatf("%s: DTCM %08h read %08h, %s %08h", name,
                              run_start + 32'(4 * index), words[index], what, expected));
        end
      end
    end
    run_first += 2 * count;
  end
  $display("%s: %0d of %0d words match the %s", name, pairs.size() / 2 - wrong, pairs.size() / 2,
           what);
endtask

// ----------------------------------------------------------------------------
// One block
// ----------------------------------------------------------------------------
real per_bit_sum[2];
real per_bit_worst[2];
int  per_bit_count[2];

task automatic run_block(cas_prog prog, int size, string block);
  string       name = $sformatf("decode K %0d %s", size, block);
  string       prefix = $sformatf("%sk%0d_%s", CASES, size, block);
  logic [31:0] stamps[$];
  int          cycles[$];
  int          wrong;
  bit          reached;

  env.block_reset();
  load_image({prefix, "_dtcm.hex"});
  if (under_load) begin
    mem.run_under_load(prog, DECODE_LOAD_BASE, LOAD_STRIDE, 1'b0, RUN_CYCLES, reached);
  end else begin
    env.load_program(prog);
    env.run(prog, RUN_CYCLES, reached);
  end
  env.sb.drain();
  if (!reached) begin
    env.error($sformatf("%s: the kernel did not reach its end bundle", name));
    return;
  end

  // Wait bounds of every requester with gathers and scatters in the load
  if (under_load) mem.judge_waits(name, RUN_CYCLES / 40);

  // Extrinsic values, boundary metrics and decoded bits of the model
  check_words(name, {prefix, "_expected.hex"}, "fixed-point model", wrong);
  if (block == "clean") check_words(name, {prefix, "_sent.hex"}, "sent bits", wrong);

  // Cycles of each half-iteration, stalls included
  env.host.read_words(TIME_BASE, 2 * HALF_ITERATIONS, stamps);
  half_cycles(stamps, cycles);
  foreach (cycles[half]) begin
    real per_bit = real'(cycles[half]) / real'(size);
    int  decoder = half % 2;
    per_bit_sum[decoder] += per_bit;
    per_bit_count[decoder]++;
    if (per_bit > per_bit_worst[decoder]) per_bit_worst[decoder] = per_bit;
    $display("%s: half-iteration %0d (decoder %0d), %0d cycles, %0.3f cycles a bit", name, half,
             decoder + 1, cycles[half], per_bit);
    env.checks++;
    if (cycles[half] <= 0 || per_bit > TARGET_CYCLES_PER_BIT) begin
      env.error($sformatf("%s: half-iteration %0d takes %0.3f cycles a bit, target %0.2f", name,
                          half, per_bit, TARGET_CYCLES_PER_BIT));
    end
  end
  $display("%s: %0d cycles from RESUME to the halt", name, env.run_cycles);

  // Registers and the whole DTCM against the ISA model
  env.compare_state(32'h0, AREA_END);
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
task automatic run(int seed, output string title);
  string   problem;
  string   blocks;
  string   names [$];
  int      size;
  cas_prog prog;
  if (!$value$plusargs("size=%d", size)) size = 1024;
  if (!$value$plusargs("blocks=%s", blocks)) blocks = "noisy,clean";
  title = $sformatf("turbo decode kernel, K %0d, %s", size, blocks);
  start_load(seed);
  announce("turbo decode kernel", $sformatf("K %0d, %s blocks", size, blocks));

  prog = read_program($sformatf("%sk%0d_program.txt", CASES, size), problem);
  if (prog == null) fail($sformatf("decode kernel program: %s", problem));
  $display("turbo decode kernel: %0d bundles, %0d syllables", prog.bundles, prog.words.size());

  names.delete();
  begin
    int start = 0;
    for (int index = 0; index <= blocks.len(); index++) begin
      if (index == blocks.len() || blocks[index] == ",") begin
        names.push_back(blocks.substr(start, index - 1));
        start = index + 1;
      end
    end
  end
  foreach (per_bit_sum[decoder]) begin
    per_bit_sum[decoder]   = 0.0;
    per_bit_worst[decoder] = 0.0;
    per_bit_count[decoder] = 0;
  end
  foreach (names[index]) run_block(prog, size, names[index]);

  // Cycles a bit of each half-iteration, against the target
  for (int decoder = 0; decoder < 2; decoder++) begin
    string which = decoder == 0 ? "first" : "second";
    string load = under_load ? "host load" : "no load";
    if (per_bit_count[decoder] > 0) begin
      $display("turbo decode kernel: K %0d, %s half-iteration, %0.3f cycles a bit (worst %0.3f, target %0.2f), %s",
               size, which, per_bit_sum[decoder] / per_bit_count[decoder],
               per_bit_worst[decoder], TARGET_CYCLES_PER_BIT, load);
    end
  end
endtask

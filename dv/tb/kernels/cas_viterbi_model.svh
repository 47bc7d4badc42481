// ============================================================================
// cas_viterbi_model.svh : Viterbi kernel on the ISA reference model
// ============================================================================
import cas_viterbi_pkg::*;

localparam int    STEP_LIMIT = 100_000;
localparam string CASES      = "dv/cases/viterbi/";

function automatic void run_block(string name, cas_viterbi_block block);
  cas_isa_model        model = new(build_m);
  cas_prog             prog = kernel_program(block);
  logic         [31:0] decisions[$];
  logic         [31:0] out_words[$];
  int                  bundles;
  model.load_program(prog);
  foreach (block.soft_words[index]) begin
    model.set_dtcm_word(SOFT_BASE + 32'(4 * index), block.soft_words[index]);
  end
  if (!run_to_end(name, model, prog, STEP_LIMIT, bundles)) return;

  for (int index = 0; index < 2 * block.size; index++) begin
    decisions.push_back(model.get_dtcm_word(DEC_BASE + 32'(4 * index)));
  end
  for (int index = 0; index < (block.size + 3) / 4; index++) begin
    out_words.push_back(model.get_dtcm_word(OUT_BASE + 32'(4 * index)));
  end
  errors += check_block(name, block, decisions, out_words, checks);
  $display("%s: %0d bundles for %0d steps and %0d bits", name, bundles, block.steps(),
           block.size);
endfunction

function automatic void run(output string title);
  string            sets  [$];
  string            list;
  string            reason;
  cas_viterbi_block blocks[$];
  if (!$value$plusargs("cases=%s", list)) list = "mpdcch";
  split_sets(list, sets);
  title = "Viterbi kernel on the ISA model";
  $display("%s, build %s", title, build_m ? "M" : "N");
  foreach (sets[set]) begin
    reason = read_blocks({CASES, sets[set], ".hex"}, blocks);
    if (reason != "") fail(reason);
    foreach (blocks[index]) begin
      run_block($sformatf("%s block %0d", sets[set], index), blocks[index]);
    end
  end
endfunction

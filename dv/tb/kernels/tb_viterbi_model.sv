// ============================================================================
// tb_viterbi_model.sv : Viterbi kernel on the ISA reference model
// ============================================================================
`timescale 1ns / 1ps

module tb_viterbi_model;
  import cas_isa_pkg::*;
  import cas_viterbi_pkg::*;

  localparam int STEP_LIMIT = 100_000;
  localparam string CASES = "dv/cases/viterbi/";

  int errors = 0;
  int checks = 0;

  function automatic void run_block(string name, cas_viterbi_block block, bit build_m);
    cas_isa_model        model = new(build_m);
    cas_prog             prog = kernel_program(block);
    cas_commit           rec;
    logic         [31:0] stop_pc = prog.addr_of("end");
    logic         [31:0] decisions [$];
    logic         [31:0] out_words [$];
    int                  bundles = 0;
    model.load_program(prog);
    foreach (block.soft_words[index]) model.set_dtcm_word(SOFT_BASE + 32'(4 * index), block.soft_words[index]);
    while (model.pc != stop_pc && !model.stopped && bundles < STEP_LIMIT) begin
      rec = model.step();
      bundles++;
      if (rec != null && rec.trap) begin
        errors++;
        $display("[ERROR] %s: trap of cause %0d at %08h", name, rec.cause, rec.pc);
        return;
      end
    end
    if (model.pc != stop_pc) begin
      errors++;
      $display("[ERROR] %s: the model did not reach the end bundle in %0d bundles", name, bundles);
      return;
    end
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

  initial begin
    string            sets   [$];
    string            list;
    string            build;
    string            reason;
    cas_viterbi_block blocks [$];
    bit               build_m;
    if (!$value$plusargs("build=%s", build)) build = "m";
    if (!$value$plusargs("cases=%s", list)) list = "mpdcch";
    build_m = build != "n";
    begin
      automatic int start = 0;
      for (int index = 0; index <= list.len(); index++) begin
        if (index == list.len() || list[index] == ",") begin
          sets.push_back(list.substr(start, index - 1));
          start = index + 1;
        end
      end
    end
    $display("Viterbi kernel on the ISA model, build %s", build_m ? "M" : "N");
    foreach (sets[set]) begin
      reason = read_blocks({CASES, sets[set], ".hex"}, blocks);
      if (reason != "") begin
        $display("TEST FAILED: %s", reason);
        $finish;
      end
      foreach (blocks[index]) begin
        run_block($sformatf("%s block %0d", sets[set], index), blocks[index], build_m);
      end
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: Viterbi kernel on the ISA model, %0d checks", checks);
    end else begin
      $display("TEST FAILED: Viterbi kernel on the ISA model, %0d errors in %0d checks", errors,
               checks);
    end
    $finish;
  end
endmodule

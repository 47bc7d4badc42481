// ============================================================================
// cas_tb_fill.svh : random words in the memory a program leaves unused
// ============================================================================
class cas_fill;
  cas_env      env;
  int unsigned state;
  int          itcm_words;
  int          dtcm_words;

  // A stream of its own, so that the program and the stimulus of a seed stay
  // as they were without the fill
  function new(cas_env env, int seed);
    this.env = env;
    state    = 32'(seed) * 32'd2246822519 ^ 32'h5BD1_E995;
    if (state == 0) state = 1;
  endfunction

  function logic [31:0] next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // --------------------------------------------------------------------------
  // ITCM around the program
  // --------------------------------------------------------------------------
  task automatic itcm(cas_prog prog);
    logic [31:0] program_end = prog.base + 32'(4 * prog.words.size());
    itcm_range(cas_pkg::ITCM_BASE, prog.base);
    itcm_range(program_end, cas_pkg::ITCM_BASE + cas_pkg::ITCM_SIZE);
  endtask

  task automatic itcm_range(logic [31:0] low, logic [31:0] high);
    logic [31:0] words[$];
    for (logic [31:0] addr = low; addr < high; addr += 4) begin
      logic [31:0] word = next();
      words.push_back(word);
      env.model.itcm[(addr-cas_pkg::ITCM_BASE)>>2] = word;
    end
    env.host.write_words(low, words);
    itcm_words += words.size();
  endtask

  // --------------------------------------------------------------------------
  // DTCM from an address to its end
  // --------------------------------------------------------------------------
  task automatic dtcm(logic [31:0] low);
    logic [31:0] words[$];
    for (logic [31:0] addr = low; addr < env.model.dtcm_size; addr += 4) words.push_back(next());
    env.load_data(low, words);
    dtcm_words += words.size();
  endtask

  // Bytes that the bench writes without the model, such as DMA buffers and
  // descriptors, are taken out of the compare.
  function void forget(logic [31:0] low, logic [31:0] high);
    for (logic [31:0] addr = low; addr < high; addr++) env.model.dtcm_known[addr] = 0;
  endfunction

  function void report(string test);
    $display("%s: %0d ITCM and %0d DTCM words filled at random", test, itcm_words, dtcm_words);
  endfunction
endclass

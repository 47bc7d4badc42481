// ============================================================================
// cas_turbo_decode_model.svh : turbo decode kernel on the ISA reference model
// ============================================================================
import cas_kernel_pkg::*;
import cas_turbo_decode_pkg::*;

localparam int STEP_LIMIT = 400_000;

// Address and word pairs of a case file
function automatic string read_pairs(string path, output logic [31:0] words[logic [31:0]]);
  int          handle;
  string       line;
  logic [31:0] address;
  logic [31:0] word;
  words.delete();
  handle = $fopen(path, "r");
  if (handle == 0) return $sformatf("cannot open %s", path);
  while (next_line(handle, line)) begin
    if ($sscanf(line, "%h %h", address, word) != 2) begin
      $fclose(handle);
      return $sformatf("unparsed line in %s: %s", path, line);
    end
    words[address] = word;
  end
  $fclose(handle);
  if (words.size() == 0) return $sformatf("no words in %s", path);
  return "";
endfunction

function automatic void compare_words(string name, cas_isa_model model, string path,
                                      string what);
  logic [31:0] words[logic [31:0]];
  string       reason = read_pairs(path, words);
  int          wrong = 0;
  if (reason != "") fail(reason);
  foreach (words[address]) begin
    checks++;
    if (model.get_dtcm_word(address) !== words[address]) begin
      wrong++;
      if (wrong <= 8) begin
        $display("[ERROR] %s: DTCM %08h is %08h, %s %08h", name, address,
                 model.get_dtcm_word(address), what, words[address]);
      end
    end
  end
  if (wrong > 0) errors++;
  $display("%s: %0d of %0d words match the %s", name, words.size() - wrong, words.size(), what);
endfunction

function automatic void run_block(cas_prog prog, int size, string block);
  string        name = $sformatf("decode K %0d %s", size, block);
  string        prefix = $sformatf("%sk%0d_%s", CASES, size, block);
  cas_isa_model model = new(build_m);
  logic  [31:0] image[logic [31:0]];
  string        reason;
  int           bundles;
  reason = read_pairs({prefix, "_dtcm.hex"}, image);
  if (reason != "") fail(reason);
  model.load_program(prog);
  foreach (image[address]) model.set_dtcm_word(address, image[address]);
  if (!run_to_end(name, model, prog, STEP_LIMIT, bundles)) return;
  compare_words(name, model, {prefix, "_expected.hex"}, "fixed-point model");
  if (block == "clean") compare_words(name, model, {prefix, "_sent.hex"}, "sent bits");
  $display("%s: %0d bundles", name, bundles);
endfunction

function automatic void run(output string title);
  string   sizes[$];
  string   list;
  string   problem;
  if (!$value$plusargs("sizes=%s", list)) list = "40";
  split_sets(list, sizes);
  title = $sformatf("turbo decode kernel on the ISA model, K %s", list);
  $display("%s, build %s", title, build_m ? "M" : "N");
  foreach (sizes[index]) begin
    int      size = sizes[index].atoi();
    cas_prog prog = read_program($sformatf("%sk%0d_program.txt", CASES, size), problem);
    if (prog == null) fail($sformatf("decode kernel program: %s", problem));
    run_block(prog, size, "noisy");
    run_block(prog, size, "clean");
  end
endfunction

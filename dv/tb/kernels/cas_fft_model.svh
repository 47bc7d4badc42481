// ============================================================================
// cas_fft_model.svh : FFT kernels on the ISA reference model
// ============================================================================
import cas_fft_pkg::*;

localparam int    STEP_LIMIT = 20_000;
localparam string CASES      = "dv/cases/fft/";

logic [31:0] table_words[logic [31:0]];
int          bins_real  [$];
int          bins_imag  [$];

// Address and word pairs of the table image
function automatic string read_tables(string path);
  int          handle;
  string       line;
  logic [31:0] address;
  logic [31:0] word;
  handle = $fopen(path, "r");
  if (handle == 0) return $sformatf("cannot open %s", path);
  while (!$feof(
      handle
  )) begin
    line = "";
    void'($fgets(line, handle));
    if (line.len() < 8 || line.substr(0, 1) == "//") continue;
    if ($sscanf(line, "%h %h", address, word) != 2) begin
      $fclose(handle);
      return $sformatf("unparsed line in %s: %s", path, line);
    end
    table_words[address] = word;
  end
  $fclose(handle);
  if (table_words.size() == 0) return $sformatf("no words in %s", path);
  return "";
endfunction

function automatic void run_transform(string name, cas_fft_transform item, cas_prog prog);
  cas_isa_model model = new(build_m);
  int           bundles;
  int           wrong = 0;
  int           in_real[$];
  int           in_imag[$];
  model.load_program(prog);
  foreach (table_words[address]) model.set_dtcm_word(address, table_words[address]);
  in_real = item.chained ? bins_real : item.x_real;
  in_imag = item.chained ? bins_imag : item.x_imag;
  foreach (in_real[index]) begin
    model.set_dtcm_word(DATA_BASE + 32'(4 * index), pack(in_real[index], in_imag[index]));
  end
  if (!run_to_end(name, model, prog, STEP_LIMIT, bundles)) return;

  bins_real.delete();
  bins_imag.delete();
  for (int index = 0; index < SIZE; index++) begin
    bins_real.push_back(0);
    bins_imag.push_back(0);
  end
  for (int position = 0; position < SIZE; position++) begin
    logic [31:0] word = model.get_dtcm_word(DATA_BASE + 32'(4 * position));
    int real_part = int'($signed(word[15:0]));
    int imag_part = int'($signed(word[31:16]));
    checks++;
    if (real_part != item.y_real[position] || imag_part != item.y_imag[position]) begin
      wrong++;
      if (wrong <= 4) begin
        $display("[ERROR] %s: word %0d is (%0d, %0d), fixed-point model (%0d, %0d)", name,
                 position, real_part, imag_part, item.y_real[position], item.y_imag[position]);
      end
    end
    bins_real[bin_at_position(position)] = real_part;
    bins_imag[bin_at_position(position)] = imag_part;
  end
  checks++;
  if (wrong > 0 || model.sticky != 5'(item.sticky)) begin
    errors++;
    $display("[ERROR] %s: %0d words differ, STICKY %0h, fixed-point model %0h", name, wrong,
             model.sticky, item.sticky);
  end
  $display("%s: %0d of %0d words match, %0d bundles", name, SIZE - wrong, SIZE, bundles);
endfunction

function automatic void run(output string title);
  string            sets      [$];
  string            list;
  string            reason;
  cas_fft_transform transforms[$];
  cas_prog          programs  [2];
  if (!$value$plusargs("cases=%s", list)) list = "random";
  split_sets(list, sets);
  title = "FFT kernels on the ISA model";
  $display("%s, build %s", title, build_m ? "M" : "N");
  reason = read_tables({CASES, "tables.hex"});
  for (int inverse = 0; inverse < 2 && reason == ""; inverse++) begin
    programs[inverse] = kernel_program(inverse[0], reason);
  end
  if (reason != "") fail(reason);
  foreach (sets[set]) begin
    reason = read_transforms({CASES, sets[set], ".txt"}, transforms);
    if (reason != "") fail(reason);
    foreach (transforms[index]) begin
      run_transform($sformatf("%s transform %0d", sets[set], index), transforms[index],
                    programs[transforms[index].inverse]);
    end
  end
endfunction

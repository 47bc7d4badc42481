// ============================================================================
// cas_turbo_decode_pkg.sv : turbo decode kernel program and case files
// ============================================================================
`timescale 1ns / 1ps

package cas_turbo_decode_pkg;
  import cas_isa_pkg::*;
  import cas_kernel_pkg::*;

  // --------------------------------------------------------------------------
  // DTCM layout
  // --------------------------------------------------------------------------
  localparam logic [31:0] TIME_BASE = 32'h0000_0100;
  localparam logic [31:0] BITS_BASE = 32'h0000_0200;
  localparam logic [31:0] DECODE_LOAD_BASE = 32'h0000_6D40;
  localparam logic [31:0] AREA_END  = 32'h0002_0000;

  localparam int    HALF_ITERATIONS       = 8;
  localparam real   TARGET_CYCLES_PER_BIT = 2.5;
  localparam string CASES                 = "dv/cases/turbo_decode/";

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------
  // Fields of a listing line, "name=value" after the slot, name and format
  function automatic bit line_fields(string line, output string slot, output string name,
                                     output string form, output int values[string],
                                     output logic [31:0] word);
    string tokens[$];
    int    start = 0;
    values.delete();
    word = 'x;
    for (int index = 0; index <= line.len(); index++) begin
      if (index == line.len() || line[index] inside {" ", "\n", "\r", "\t"}) begin
        if (index > start) tokens.push_back(line.substr(start, index - 1));
        start = index + 1;
      end
    end
    if (tokens.size() < 4) return 0;
    slot = tokens[0];
    name = tokens[1];
    form = tokens[2];
    for (int index = 3; index < tokens.size(); index++) begin
      int    equals = -1;
      string key;
      string text;
      int    value;
      foreach (tokens[index][position]) begin
        if (tokens[index][position] == "=" && equals < 0) equals = position;
      end
      if (equals < 1) return 0;
      key  = tokens[index].substr(0, equals - 1);
      text = tokens[index].substr(equals + 1, tokens[index].len() - 1);
      if (key == "word") begin
        if ($sscanf(text, "%h", word) != 1) return 0;
      end else begin
        if ($sscanf(text, "%d", value) != 1) return 0;
        values[key] = value;
      end
    end
    return !$isunknown(word);
  endfunction

  // The syllable of a listing line through the table-driven encoder. Returns
  // an empty reason or why the line was refused.
  function automatic string encode_line(string slot, string name, string form, int f[string],
                                        output logic [31:0] word);
    int    slot_class;
    insn_t entry;
    case (slot)
      "S":     slot_class = 0;
      "LS":    slot_class = 1;
      "V0":    slot_class = 2;
      "V1":    slot_class = 3;
      default: return $sformatf("unknown slot %s", slot);
    endcase
    entry = '{name: "", cls: 3'd0, op: 6'd0, fmt: FMT_R, turbo: 1'b0};
    cas_isa_table::build();
    foreach (cas_isa_table::entries[index]) begin
      if (cas_isa_table::entries[index].name == name &&
          cas_isa_table::entries[index].cls == 3'(slot_class)) begin
        entry = cas_isa_table::entries[index];
      end
    end
    if (entry.name == "") return $sformatf("%s is not in the instruction table for %s", name, slot);
    case (form)
      "R":    word = cas_enc::r(name, f["rd"], f["rs1"], f["rs2"]);
      "I":    word = cas_enc::i(name, f["rd"], f["rs1"], f["imm"]);
      "U":    word = cas_enc::u(name, f["rd"], f["imm"]);
      "LI":   word = cas_enc::loopi(f["loop"], f["elem"][0], f["count"], f["end"]);
      "C":    word = cas_enc::csrr(f["rd"], f["csr"]);
      "PGET": word = cas_enc::pget(f["rd"], f["pa"]);
      "J":    word = cas_enc::j(name, f["offset"]);
      "M":    word = cas_enc::m(name, f["rt"], f["rb"], f["amode"], f["bits"], f["pred"]);
      "V":    word = cas_enc::v(slot_class - 2, name, f["vd"], f["va"], f["vb"], f["f4"], f["pred"]);
      // Format Q: register 21:17, rs1 16:12, rs2 11:7, engine 6, zero 5:3,
      // predicate 2:0, with the opcode from the table
      "Q": begin
        word = cas_enc::head(entry, {5'(f["t"]), 5'(f["rs1"]), 5'(f["rs2"]), 1'(f["q"]), 3'd0,
                                     3'(f["pred"])});
      end
      default: return $sformatf("unknown format %s of %s", form, name);
    endcase
    return "";
  endfunction

  // Reads a program listing, encodes every syllable through the instruction
  // table and checks it against the word of the listing. Returns null with
  // the reason in problem.
  function automatic cas_prog read_program(string path, output string problem);
    cas_prog     prog = new();
    int          handle;
    string       line;
    string       lines[$];
    handle = $fopen(path, "r");
    if (handle == 0) begin
      problem = $sformatf("cannot open %s", path);
      return null;
    end
    while (next_line(handle, line)) lines.push_back(line);
    $fclose(handle);
    if (lines.size() == 0) begin
      problem = $sformatf("no syllable in %s", path);
      return null;
    end
    foreach (lines[index]) begin
      string       slot;
      string       name;
      string       form;
      int          values[string];
      logic [31:0] listed;
      logic [31:0] word;
      if (!line_fields(lines[index], slot, name, form, values, listed)) begin
        problem = $sformatf("unparsed line in %s: %s", path, lines[index]);
        return null;
      end
      problem = encode_line(slot, name, form, values, word);
      if (problem != "") return null;
      if (word[30:0] !== listed[30:0]) begin
        problem = $sformatf("%s, syllable %0d (%s): encoder %08h, listing %08h", path, index,
                            name, word, listed);
        return null;
      end
      if (index == lines.size() - 1) prog.label("end");
      prog.add(word);
      if (listed[31]) prog.stop();
    end
    if (!lines.size() || prog.bundle_start != prog.words.size()) begin
      problem = $sformatf("%s does not end with a whole bundle", path);
      return null;
    end
    prog.finish();
    problem = "";
    return prog;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle figures
  // --------------------------------------------------------------------------
  // Cycles of each half-iteration from the CYCLE pairs the kernel stores
  function automatic void half_cycles(logic [31:0] stamps[$], output int cycles[$]);
    cycles.delete();
    for (int half = 0; half < HALF_ITERATIONS; half++) begin
      cycles.push_back(int'(stamps[2*half+1] - stamps[2*half]));
    end
  endfunction
endpackage

// ============================================================================
// cas_isa_enc.svh : instruction table, syllable encoder, program builder
// ============================================================================

// ----------------------------------------------------------------------------
// Instruction table
// ----------------------------------------------------------------------------
typedef enum int {
  FMT_R,
  FMT_I,
  FMT_U,
  FMT_B,
  FMT_J,
  FMT_LI,
  FMT_LR,
  FMT_P,
  FMT_PMOV,
  FMT_PGET,
  FMT_C,
  FMT_M,
  FMT_V,
  FMT_Q
} fmt_e;

typedef struct {
  string      name;
  logic [2:0] cls;
  logic [5:0] op;
  fmt_e       fmt;
  bit         turbo;
} insn_t;

class cas_isa_table;
  static insn_t entries[$];
  static bit    built = 0;

  static function void add(string name, logic [2:0] cls, logic [5:0] op, fmt_e fmt, bit turbo = 0);
    insn_t entry;
    entry.name  = name;
    entry.cls   = cls;
    entry.op    = op;
    entry.fmt   = fmt;
    entry.turbo = turbo;
    entries.push_back(entry);
  endfunction

  static function void build();
    string valu[$];
    if (built) return;
    built = 1;

    // Scalar slot
    add("NOP", 3'd0, 6'h00, FMT_R);
    add("ADD", 3'd0, 6'h01, FMT_R);
    add("SUB", 3'd0, 6'h02, FMT_R);
    add("AND", 3'd0, 6'h03, FMT_R);
    add("OR", 3'd0, 6'h04, FMT_R);
    add("XOR", 3'd0, 6'h05, FMT_R);
    add("SLL", 3'd0, 6'h06, FMT_R);
    add("SRL", 3'd0, 6'h07, FMT_R);
    add("SRA", 3'd0, 6'h08, FMT_R);
    add("SLT", 3'd0, 6'h09, FMT_R);
    add("SLTU", 3'd0, 6'h0A, FMT_R);
    add("MIN", 3'd0, 6'h0B, FMT_R);
    add("MAX", 3'd0, 6'h0C, FMT_R);
    add("ADDS", 3'd0, 6'h0D, FMT_R);
    add("SUBS", 3'd0, 6'h0E, FMT_R);
    add("ADDH2S", 3'd0, 6'h0F, FMT_R);
    add("ADDPK", 3'd0, 6'h10, FMT_R);
    add("MUL", 3'd0, 6'h11, FMT_R);
    add("MULH", 3'd0, 6'h12, FMT_R);
    add("MULHU", 3'd0, 6'h13, FMT_R);
    add("ADDM", 3'd0, 6'h14, FMT_R);
    add("ADDI", 3'd0, 6'h18, FMT_I);
    add("ANDI", 3'd0, 6'h19, FMT_I);
    add("ORI", 3'd0, 6'h1A, FMT_I);
    add("XORI", 3'd0, 6'h1B, FMT_I);
    add("SLLI", 3'd0, 6'h1C, FMT_I);
    add("SRLI", 3'd0, 6'h1D, FMT_I);
    add("SRAI", 3'd0, 6'h1E, FMT_I);
    add("SLTI", 3'd0, 6'h1F, FMT_I);
    add("MOVI", 3'd0, 6'h20, FMT_U);
    add("MOVHI", 3'd0, 6'h21, FMT_U);
    add("J", 3'd0, 6'h24, FMT_J);
    add("CALL", 3'd0, 6'h25, FMT_J);
    add("JR", 3'd0, 6'h26, FMT_R);
    add("CALLR", 3'd0, 6'h27, FMT_R);
    add("BEQ", 3'd0, 6'h28, FMT_B);
    add("BNE", 3'd0, 6'h29, FMT_B);
    add("BLT", 3'd0, 6'h2A, FMT_B);
    add("BGE", 3'd0, 6'h2B, FMT_B);
    add("BLTU", 3'd0, 6'h2C, FMT_B);
    add("BGEU", 3'd0, 6'h2D, FMT_B);
    add("BEQ.T", 3'd0, 6'h38, FMT_B);
    add("BNE.T", 3'd0, 6'h39, FMT_B);
    add("BLT.T", 3'd0, 6'h3A, FMT_B);
    add("BGE.T", 3'd0, 6'h3B, FMT_B);
    add("BLTU.T", 3'd0, 6'h3C, FMT_B);
    add("BGEU.T", 3'd0, 6'h3D, FMT_B);
    add("RETT", 3'd0, 6'h2E, FMT_R);
    add("TRAP", 3'd0, 6'h2F, FMT_I);
    add("WFI", 3'd0, 6'h22, FMT_R);
    add("LOOPI", 3'd0, 6'h30, FMT_LI);
    add("LOOPR", 3'd0, 6'h31, FMT_LR);
    add("CSRR", 3'd0, 6'h32, FMT_C);
    add("CSRW", 3'd0, 6'h33, FMT_C);
    add("PAND", 3'd0, 6'h34, FMT_P);
    add("POR", 3'd0, 6'h35, FMT_P);
    add("PXOR", 3'd0, 6'h36, FMT_P);
    add("PANDN", 3'd0, 6'h37, FMT_P);
    add("PMOV", 3'd0, 6'h3E, FMT_PMOV);
    add("PGET", 3'd0, 6'h3F, FMT_PGET);

    // Load-store slots
    add("LB", 3'd1, 6'h00, FMT_M);
    add("LBU", 3'd1, 6'h01, FMT_M);
    add("LH", 3'd1, 6'h02, FMT_M);
    add("LHU", 3'd1, 6'h03, FMT_M);
    add("LW", 3'd1, 6'h04, FMT_M);
    add("LD", 3'd1, 6'h05, FMT_M);
    add("VLD", 3'd1, 6'h06, FMT_M);
    add("SB", 3'd1, 6'h08, FMT_M);
    add("SH", 3'd1, 6'h09, FMT_M);
    add("SW", 3'd1, 6'h0A, FMT_M);
    add("SD", 3'd1, 6'h0B, FMT_M);
    add("VST", 3'd1, 6'h0C, FMT_M);

    // QPP engines
    add("VLDQ", 3'd1, 6'h10, FMT_Q);
    add("VSTQ", 3'd1, 6'h11, FMT_Q);
    add("QSETB", 3'd1, 6'h12, FMT_Q);
    add("QSETP", 3'd1, 6'h13, FMT_Q);
    add("QSETH", 3'd1, 6'h14, FMT_Q);
    add("QGETB", 3'd1, 6'h15, FMT_Q);
    add("QGETP", 3'd1, 6'h16, FMT_Q);
    add("QGETH", 3'd1, 6'h17, FMT_Q);

    // Vector ALU in both vector slots
    valu = '{
        "VADD",
        "VSUB",
        "VADDS",
        "VSUBS",
        "VMIN",
        "VMAX",
        "VABS",
        "VNEG",
        "VAND",
        "VOR",
        "VXOR",
        "VSHL",
        "VSRA",
        "VSRL",
        "VSHLS",
        "VSEL",
        "VCMPEQ",
        "VCMPLT",
        "VCMPLE",
        "VBCAST",
        "VMOVI",
        "VMOV",
        "VRADD",
        "VRMAX",
        "VRMAXI"
    };
    foreach (valu[index]) begin
      add(valu[index], 3'd2, 6'(index), FMT_V);
      add(valu[index], 3'd3, 6'(index), FMT_V);
    end

    // V0 multiply-accumulate and extrinsic
    add("VMUL", 3'd2, 6'h20, FMT_V);
    add("VMAC", 3'd2, 6'h21, FMT_V);
    add("VMSU", 3'd2, 6'h22, FMT_V);
    add("VCMUL", 3'd2, 6'h23, FMT_V);
    add("VCMAC", 3'd2, 6'h24, FMT_V);
    add("VCMULJ", 3'd2, 6'h25, FMT_V);
    add("VCMACJ", 3'd2, 6'h26, FMT_V);
    add("VRND", 3'd2, 6'h27, FMT_V);
    add("VMULR", 3'd2, 6'h28, FMT_V);
    add("VCMULR", 3'd2, 6'h29, FMT_V);
    add("VEXT", 3'd2, 6'h30, FMT_V, 1);
    add("VVACS", 3'd2, 6'h31, FMT_V);
    add("VFFT4", 3'd2, 6'h32, FMT_V);
    add("VEXTR", 3'd2, 6'h19, FMT_V);

    // V1 permutes, soft bits and ACS
    add("VILV", 3'd3, 6'h20, FMT_V);
    add("VDILV", 3'd3, 6'h21, FMT_V);
    add("VCILV", 3'd3, 6'h22, FMT_V);
    add("VCDILV", 3'd3, 6'h23, FMT_V);
    add("VROT", 3'd3, 6'h24, FMT_V);
    add("VSPLAT", 3'd3, 6'h25, FMT_V);
    add("VEXTR", 3'd3, 6'h26, FMT_V);
    add("VINS", 3'd3, 6'h27, FMT_V);
    add("VPERM", 3'd3, 6'h28, FMT_V);
    add("VREV", 3'd3, 6'h29, FMT_V);
    add("VPACK8", 3'd3, 6'h30, FMT_V);
    add("VPACK6", 3'd3, 6'h31, FMT_V);
    add("VPACK4", 3'd3, 6'h32, FMT_V);
    add("VUNPK8", 3'd3, 6'h33, FMT_V);
    add("VUNPK6", 3'd3, 6'h34, FMT_V);
    add("VUNPK4", 3'd3, 6'h35, FMT_V);
    add("VACSF", 3'd3, 6'h38, FMT_V, 1);
    add("VACSB", 3'd3, 6'h39, FMT_V, 1);
  endfunction

  static function insn_t find(string name, int cls = -1);
    build();
    foreach (entries[index]) begin
      if (entries[index].name == name && (cls < 0 || entries[index].cls == 3'(cls))) begin
        return entries[index];
      end
    end
    $fatal(1, "encoder: no instruction %s in class %0d", name, cls);
    return entries[0];
  endfunction

  static function bit lookup(logic [2:0] cls, logic [5:0] op, output insn_t entry);
    build();
    foreach (entries[index]) begin
      if (entries[index].cls == cls && entries[index].op == op) begin
        entry = entries[index];
        return 1;
      end
    end
    return 0;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Syllable encoder
// ----------------------------------------------------------------------------
class cas_enc;
  static function logic [31:0] head(insn_t entry, logic [21:0] operands);
    return {1'b0, entry.cls, entry.op, operands};
  endfunction

  static function logic [31:0] check(insn_t entry, fmt_e fmt);
    if (entry.fmt != fmt) $fatal(1, "encoder: %s is not format %s", entry.name, fmt.name());
    return 0;
  endfunction

  // Scalar formats
  static function logic [31:0] r(string name, int rd, int rs1, int rs2);
    insn_t entry = cas_isa_table::find(name, 0);
    void'(check(entry, FMT_R));
    return head(entry, {5'(rd), 5'(rs1), 5'(rs2), 7'd0});
  endfunction

  static function logic [31:0] i(string name, int rd, int rs1, int imm);
    insn_t entry = cas_isa_table::find(name, 0);
    void'(check(entry, FMT_I));
    return head(entry, {5'(rd), 5'(rs1), 12'(imm)});
  endfunction

  static function logic [31:0] u(string name, int rd, int imm);
    insn_t entry = cas_isa_table::find(name, 0);
    void'(check(entry, FMT_U));
    return head(entry, {5'(rd), 17'(imm)});
  endfunction

  static function logic [31:0] b(string name, int rs1, int rs2, int offset);
    insn_t entry = cas_isa_table::find(name, 0);
    void'(check(entry, FMT_B));
    return head(entry, {5'(rs1), 5'(rs2), 12'(offset)});
  endfunction

  static function logic [31:0] j(string name, int offset);
    insn_t entry = cas_isa_table::find(name, 0);
    void'(check(entry, FMT_J));
    return head(entry, 22'(offset));
  endfunction

  static function logic [31:0] loopi(int loop, bit elem, int count, int end_words);
    insn_t entry = cas_isa_table::find("LOOPI", 0);
    return head(entry, {1'(loop), elem, 10'(count), 10'(end_words)});
  endfunction

  static function logic [31:0] loopr(int loop, bit elem, int rs1, int end_words);
    insn_t entry = cas_isa_table::find("LOOPR", 0);
    return head(entry, {1'(loop), elem, 3'd0, 5'(rs1), 2'd0, 10'(end_words)});
  endfunction

  static function logic [31:0] csrr(int rd, int csr);
    insn_t entry = cas_isa_table::find("CSRR", 0);
    return head(entry, {5'(rd), 5'd0, 12'(csr)});
  endfunction

  static function logic [31:0] csrw(int rs1, int csr);
    insn_t entry = cas_isa_table::find("CSRW", 0);
    return head(entry, {5'd0, 5'(rs1), 12'(csr)});
  endfunction

  static function logic [31:0] p(string name, int pd, int pa, int pb);
    insn_t entry = cas_isa_table::find(name, 0);
    void'(check(entry, FMT_P));
    return head(entry, {2'd0, 3'(pd), 2'd0, 3'(pa), 2'd0, 3'(pb), 7'd0});
  endfunction

  static function logic [31:0] pmov(int pd, int rs1);
    insn_t entry = cas_isa_table::find("PMOV", 0);
    return head(entry, {2'd0, 3'(pd), 5'(rs1), 12'd0});
  endfunction

  static function logic [31:0] pget(int rd, int pa);
    insn_t entry = cas_isa_table::find("PGET", 0);
    return head(entry, {5'(rd), 2'd0, 3'(pa), 12'd0});
  endfunction

  static function logic [31:0] nop();
    return r("NOP", 0, 0, 0);
  endfunction

  static function logic [31:0] trap(int value);
    return i("TRAP", 0, 0, value);
  endfunction

  static function logic [31:0] rett();
    return r("RETT", 0, 0, 0);
  endfunction

  static function logic [31:0] wfi();
    return r("WFI", 0, 0, 0);
  endfunction

  // Load-store format, mode field given raw
  static function logic [31:0] m(string name, int rt, int rb, int amode, int mode_bits,
                                 int pred = 0);
    insn_t entry = cas_isa_table::find(name, 1);
    return head(entry, {5'(rt), 5'(rb), 2'(amode), 7'(mode_bits), 3'(pred)});
  endfunction

  static function logic [31:0] m_imm(string name, int rt, int rb, int imm7, int pred = 0);
    return m(name, rt, rb, 0, 7'(imm7), pred);
  endfunction

  static function logic [31:0] m_reg(string name, int rt, int rb, int ri, int pred = 0);
    return m(name, rt, rb, 1, {5'(ri), 2'd0}, pred);
  endfunction

  static function logic [31:0] m_circ_reg(string name, int rt, int rb, int ri, int pred = 0);
    return m(name, rt, rb, 2, {5'(ri), 2'b00}, pred);
  endfunction

  static function logic [31:0] m_circ_imm(string name, int rt, int rb, int imm5, int pred = 0);
    return m(name, rt, rb, 2, {5'(imm5), 2'b10}, pred);
  endfunction

  static function logic [31:0] m_brev(string name, int rt, int rb, int ri, int pred = 0);
    return m(name, rt, rb, 3, {5'(ri), 2'd0}, pred);
  endfunction

  // Vector format
  static function logic [31:0] v(int slot, string name, int vd, int va, int vb, int f4 = 0,
                                 int pred = 0);
    insn_t entry = cas_isa_table::find(name, 2 + slot);
    return head(entry, {5'(vd), 5'(va), 5'(vb), 4'(f4), 3'(pred)});
  endfunction

  static function logic [31:0] v0(string name, int vd, int va, int vb, int f4 = 0, int pred = 0);
    return v(0, name, vd, va, vb, f4, pred);
  endfunction

  static function logic [31:0] v1(string name, int vd, int va, int vb, int f4 = 0, int pred = 0);
    return v(1, name, vd, va, vb, f4, pred);
  endfunction

  // VVACS: scalar destination r16 to r31 in f4, group in the pred field
  static function logic [31:0] vvacs(int vd, int va, int rs, int rdec, int group);
    return v(0, "VVACS", vd, va, rs, rdec - 16, group);
  endfunction

  // VFFT4: half in f4[3], inverse direction in f4[2], shift in f4[1:0]
  static function logic [31:0] vfft4(int vd, int va, int vb, int half, int inverse, int shift,
                                     int pred = 0);
    return v(0, "VFFT4", vd, va, vb, {1'(half), 1'(inverse), 2'(shift)}, pred);
  endfunction

  // QPP format: register 21:17, rs1 16:12, rs2 11:7, engine 6, zero 5:3
  static function logic [31:0] q(string name, int reg_field, int rs1, int rs2, int engine,
                                 int pred = 0);
    insn_t entry = cas_isa_table::find(name, 1);
    void'(check(entry, FMT_Q));
    return head(entry, {5'(reg_field), 5'(rs1), 5'(rs2), 1'(engine), 3'd0, 3'(pred)});
  endfunction

  static function logic [31:0] vldq(int vt, int engine, int pred = 0);
    return q("VLDQ", vt, 0, 0, engine, pred);
  endfunction

  static function logic [31:0] vstq(int vt, int engine, int pred = 0);
    return q("VSTQ", vt, 0, 0, engine, pred);
  endfunction

  static function logic [31:0] qsetb(int engine, int rs1, int rs2);
    return q("QSETB", 0, rs1, rs2, engine);
  endfunction

  static function logic [31:0] qsetp(int engine, int vs);
    return q("QSETP", vs, 0, 0, engine);
  endfunction

  static function logic [31:0] qseth(int engine, int vs);
    return q("QSETH", vs, 0, 0, engine);
  endfunction

  static function logic [31:0] qgetb(int rd, int engine);
    return q("QGETB", rd, 0, 0, engine);
  endfunction

  static function logic [31:0] qgetp(int vt, int engine);
    return q("QGETP", vt, 0, 0, engine);
  endfunction

  static function logic [31:0] qgeth(int vt, int engine);
    return q("QGETH", vt, 0, 0, engine);
  endfunction

  static function logic [31:0] vmovi(int slot, int vd, int imm10, int pred = 0);
    logic [9:0] imm = 10'(imm10);
    return v(slot, "VMOVI", vd, imm[9:5], imm[4:0], 0, pred);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Program builder with labels
// ----------------------------------------------------------------------------
typedef enum int {
  FIX_B,
  FIX_J,
  FIX_END
} fix_e;

typedef struct {
  int    index;
  int    bundle_index;
  string label;
  fix_e  kind;
} fixup_t;

class cas_prog;
  logic   [31:0] words          [$];
  int            labels[string];
  fixup_t        fixups         [$];
  int            bundle_start;
  int            bundles;
  logic   [31:0] base;

  function new(logic [31:0] base = cas_pkg::ITCM_BASE);
    this.base    = base;
    bundle_start = 0;
    bundles      = 0;
  endfunction

  function logic [31:0] here();
    return base + 32'(4 * words.size());
  endfunction

  function void label(string name);
    if (labels.exists(name)) $fatal(1, "program: label %s defined twice", name);
    labels[name] = words.size();
  endfunction

  function logic [31:0] addr_of(string name);
    if (!labels.exists(name)) $fatal(1, "program: label %s not defined", name);
    return base + 32'(4 * labels[name]);
  endfunction

  // Syllables are added one at a time and stop() closes the bundle.
  function void add(logic [31:0] word);
    if (words.size() == bundle_start + 5) $fatal(1, "program: bundle over five syllables");
    words.push_back(word);
  endfunction

  function void add_ref(logic [31:0] word, string name, fix_e kind);
    fixup_t fix;
    fix.index        = words.size();
    fix.bundle_index = bundle_start;
    fix.label        = name;
    fix.kind         = kind;
    fixups.push_back(fix);
    add(word);
  endfunction

  function void stop();
    if (words.size() == bundle_start) $fatal(1, "program: empty bundle");
    words[words.size()-1][31] = 1'b1;
    bundle_start = words.size();
    bundles++;
  endfunction

  function void one(logic [31:0] word);
    add(word);
    stop();
  endfunction

  // A bundle whose syllables carry no stop bit, for illegal-bundle tests
  function void raw(logic [31:0] word);
    words.push_back(word);
    bundle_start = words.size();
  endfunction

  // Load a 32-bit constant in two bundles
  function void li(int rd, logic [31:0] value);
    one(cas_enc::u("MOVI", rd, int'({{15{value[16]}}, value[16:0]})));
    if (value[31:16] != {16{value[16]}}) one(cas_enc::u("MOVHI", rd, int'({1'b0, value[31:16]})));
  endfunction

  function void finish();
    foreach (fixups[index]) begin
      fixup_t fix = fixups[index];
      int delta = labels.exists(fix.label) ? labels[fix.label] - fix.bundle_index : 0;
      if (!labels.exists(fix.label)) $fatal(1, "program: label %s not defined", fix.label);
      case (fix.kind)
        FIX_B:   words[fix.index][11:0] = 12'(delta);
        FIX_J:   words[fix.index][21:0] = 22'(delta);
        default: words[fix.index][9:0] = 10'(delta);
      endcase
    end
    fixups.delete();
  endfunction
endclass

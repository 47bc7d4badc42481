// ============================================================================
// cas_isa_gen.svh : constrained-random bundle generator
// ============================================================================

// Register roles in generated programs. Pointers are only moved by bounded
// post-increments and reloaded before their drift budget runs out, so every
// generated access stays inside the initialized data area without a model.
class cas_gen;
  // Data area, written by the bench before the program starts
  localparam int DATA_WORDS = 8192;
  localparam int POINTER_BUDGET = 40;
  localparam int HISTORY = 8;

  localparam int R_CIRC = 2;
  localparam int R_DESC = 3;
  localparam int R_VPTR = 6;
  localparam int R_STEP = 7;
  localparam int R_BREV = 8;
  localparam int R_BREV_STEP = 9;
  localparam int R_SKIP = 27;
  localparam int R_COUNT = 28;
  localparam int R_SCRATCH = 29;
  localparam int R_ADDR = 30;

  bit                 build_m;
  int unsigned        state;
  cas_prog            prog;
  // Address of the trap handler of the last prologue, also known where the
  // program is written in more than one part
  logic        [31:0] handler_pc;
  // Base of the random programs, the ITCM unless a test runs them from
  // system memory
  logic        [31:0] code_base                   = cas_pkg::ITCM_BASE;
  logic        [31:0] dtcm_words    [DATA_WORDS];

  // Interrupt handler: stack and per-source action words in the DTCM, out of
  // the data area. An action word holds CLEAR (bit 0, W1C of the pending
  // bit), MASK (bit 1, clear the enable bit), NEST (bit 2, set STATUS.IE for
  // the body) and a delay count in bits 31:16.
  localparam logic [31:0] IRQ_STACK = 32'h0000_E000;
  localparam logic [31:0] IRQ_ACTIONS = 32'h0000_E800;
  localparam int R_SP = 0;
  localparam int ACT_CLEAR = 1;
  localparam int ACT_MASK = 2;
  localparam int ACT_NEST = 4;

  // Shares in percent
  int                 illegal_share               = 3;
  int                 fault_share                 = 4;
  int                 branch_share                = 8;
  int                 loop_share                  = 6;
  int                 viterbi_share               = 2;

  // VFFT4 in slot V0 and the full-scale VFFT4 sequence
  int                 fft_share                   = 4;
  int                 fft_edge_share              = 2;

  // QPP blocks in the body, QPP bundles in loop bodies while qpp_share is
  // above 0, and VEXTR in slot V0
  int                 qpp_share                   = 4;
  int                 qpp_body_share              = 10;
  int                 vextr_v0_share              = 3;

  // MPU enabled by the prologue with regions that grant every access made
  bit                 mpu_random;

  // The plain prologue's handler also takes DATA_ERROR, which can replace
  // any bundle: it keeps r29 and r30 in two save words at r0, reads TRAP_TVAL
  // and returns to EPC
  localparam logic [31:0] ECC_SAVE = IRQ_STACK;
  bit                 ecc_handler;

  int                 pointer_uses  [        32];
  int                 planned_traps;
  int                 shadow_traps;
  int                 multiplier;
  int                 labels;
  int                 s_history     [         $];
  int                 v_history     [         $];
  int                 pending_label [         $];
  int                 pending_count [         $];

  function new(int seed, bit build_m = 1);
    this.build_m = build_m;
    state = 32'(seed) * 32'd2654435761 ^ 32'h9E37_79B9;
    if (state == 0) state = 1;
    foreach (dtcm_words[index]) dtcm_words[index] = next();
    multiplier = 1;
    labels     = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Random source
  // --------------------------------------------------------------------------
  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function int range(int low, int high);
    return low + int'(next() % 32'(high - low + 1));
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  function void init_dtcm(cas_isa_model model);
    foreach (dtcm_words[index]) model.set_dtcm_word(32'(4 * index), dtcm_words[index]);
  endfunction

  function string new_label(string stem);
    labels++;
    return $sformatf("%s_%0d", stem, labels);
  endfunction

  // --------------------------------------------------------------------------
  // Register choice
  // --------------------------------------------------------------------------
  function int s_source();
    if (s_history.size() > 0 && chance(50)) return s_history[range(0, s_history.size()-1)];
    return range(0, 31);
  endfunction

  function int v_source();
    if (v_history.size() > 0 && chance(50)) return v_history[range(0, v_history.size()-1)];
    return range(0, 31);
  endfunction

  function int s_dest(ref logic [31:0] writes, input int low = 10);
    for (int tries = 0; tries < 50; tries++) begin
      int candidate = range(low, 26);
      if (!writes[candidate]) begin
        writes[candidate] = 1;
        s_history.push_front(candidate);
        if (s_history.size() > HISTORY) void'(s_history.pop_back());
        return candidate;
      end
    end
    return -1;
  endfunction

  function int s_pair_dest(ref logic [31:0] writes);
    for (int tries = 0; tries < 50; tries++) begin
      int candidate = 2 * range(5, 12);
      if (!writes[candidate] && !writes[candidate+1]) begin
        writes[candidate]   = 1;
        writes[candidate+1] = 1;
        return candidate;
      end
    end
    return -1;
  endfunction

  function int v_dest(ref logic [31:0] writes, input bit pair = 0);
    for (int tries = 0; tries < 50; tries++) begin
      int candidate = pair ? 2 * range(0, 15) : range(0, 31);
      if (!writes[candidate] && !(pair && writes[candidate+1])) begin
        writes[candidate] = 1;
        if (pair) writes[candidate+1] = 1;
        v_history.push_front(candidate);
        if (v_history.size() > HISTORY) void'(v_history.pop_back());
        return candidate;
      end
    end
    return -1;
  endfunction

  function int p_dest(ref logic [7:0] writes);
    for (int tries = 0; tries < 20; tries++) begin
      int candidate = range(0, 7);
      if (!writes[candidate]) begin
        writes[candidate] = 1;
        return candidate;
      end
    end
    return -1;
  endfunction

  function int pred_field();
    return chance(50) ? 0 : range(1, 7);
  endfunction

  // --------------------------------------------------------------------------
  // Pointer values
  // --------------------------------------------------------------------------
  function logic [31:0] pointer_start(int index);
    case (index)
      R_VPTR:  return 32'h5000 + 32'(2 * (2 * range(-200, 200) + 1));
      R_CIRC:  return 32'h6000 + 32'(8 * range(0, 31));
      R_BREV:  return 32'h7000 + 32'(range(0, 127));
      default: return 32'h4000 + 32'(8 * range(-128, 128));
    endcase
  endfunction

  function void reload_pointer(int index);
    prog.li(index, pointer_start(index));
    pointer_uses[index] = 0;
  endfunction

  function void reload_worn_pointers();
    int pointers[4] = '{1, 4, 5, R_VPTR};
    foreach (pointers[index]) begin
      if (pointer_uses[pointers[index]] > POINTER_BUDGET) reload_pointer(pointers[index]);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Scalar slot
  // --------------------------------------------------------------------------
  function logic [31:0] scalar_syllable(ref logic [31:0] swrites, ref logic [7:0] pwrites);
    string alu_r[$] = '{
        "ADD",
        "SUB",
        "AND",
        "OR",
        "XOR",
        "SLL",
        "SRL",
        "SRA",
        "SLT",
        "SLTU",
        "MIN",
        "MAX",
        "ADDS",
        "SUBS",
        "ADDH2S",
        "ADDPK",
        "MUL",
        "MULH",
        "MULHU",
        "ADDM"
    };
    string alu_i[$] = '{"ADDI", "ANDI", "ORI", "XORI", "SLTI"};
    string shifts[$] = '{"SLLI", "SRLI", "SRAI"};
    string plogic[$] = '{"PAND", "POR", "PXOR", "PANDN"};
    int choice = range(0, 99);
    int rd;
    if (choice < 40) begin
      rd = s_dest(swrites);
      return cas_enc::r(alu_r[range(0, alu_r.size()-1)], rd, s_source(), s_source());
    end
    if (choice < 55) begin
      rd = s_dest(swrites);
      return cas_enc::i(alu_i[range(0, alu_i.size()-1)], rd, s_source(), range(-2048, 2047));
    end
    if (choice < 62) begin
      rd = s_dest(swrites);
      return cas_enc::i(shifts[range(0, 2)], rd, s_source(), range(0, 31));
    end
    if (choice < 68) begin
      rd = s_dest(swrites);
      if (chance(50)) return cas_enc::u("MOVI", rd, range(-65536, 65535));
      return cas_enc::u("MOVHI", rd, range(0, 65535));
    end
    if (choice < 78) begin
      int pd = p_dest(pwrites);
      if (pd < 0) return cas_enc::nop();
      return cas_enc::p(plogic[range(0, 3)], pd, range(0, 7), range(0, 7));
    end
    if (choice < 84) begin
      int pd = p_dest(pwrites);
      if (pd < 0) return cas_enc::nop();
      return cas_enc::pmov(pd, s_source());
    end
    if (choice < 88) begin
      rd = s_dest(swrites);
      return cas_enc::pget(rd, range(0, 7));
    end
    if (choice < 93) begin
      rd = s_dest(swrites);
      return cas_enc::csrr(rd, cas_pkg::CSR_STICKY);
    end
    if (choice < 96) return cas_enc::csrw(s_source(), cas_pkg::CSR_STICKY);
    return cas_enc::nop();
  endfunction

  // --------------------------------------------------------------------------
  // Load-store slots
  // --------------------------------------------------------------------------
  function logic [31:0] ls_syllable(ref logic [31:0] swrites, ref logic [31:0] vwrites);
    int kind = range(0, 99);
    int mode = range(0, 99);
    string name;
    int size;
    int rt;
    int rb;
    bit store;
    bit vector;
    string scalar_loads[$] = '{"LB", "LBU", "LH", "LHU", "LW", "LD"};
    string scalar_stores[$] = '{"SB", "SH", "SW", "SD"};
    int load_sizes[$] = '{1, 1, 2, 2, 4, 8};
    int store_sizes[$] = '{1, 2, 4, 8};

    if (kind < 30) begin
      int pick = range(0, 5);
      name = scalar_loads[pick];
      size = load_sizes[pick];
    end else if (kind < 55) begin
      int pick = range(0, 3);
      name  = scalar_stores[pick];
      size  = store_sizes[pick];
      store = 1;
    end else if (kind < 80) begin
      name   = "VLD";
      size   = 16;
      vector = 1;
    end else begin
      name   = "VST";
      size   = 16;
      vector = 1;
      store  = 1;
    end

    // Byte accesses walk a bit-reversed table
    if (size == 1 && mode >= 85 && !swrites[R_BREV]) begin
      swrites[R_BREV] = 1;
      rt = store ? s_source() : s_dest(swrites);
      if (rt < 0) return cas_enc::nop();
      return cas_enc::m_brev(name, rt, R_BREV, R_BREV_STEP);
    end

    // Circular buffer, not for SD and not with a register step for scalar stores
    if (mode >= 70 && mode < 85 && !swrites[R_CIRC] && name != "SD") begin
      bit use_imm = store && !vector ? 1 : chance(60);
      int imm = (size >= 8) ? (chance(50) ? 1 : -1) : (chance(50) ? 8 / size : -8 / size);
      swrites[R_CIRC] = 1;
      rt = pick_data(name, store, vector, swrites, vwrites);
      if (rt < 0) return cas_enc::nop();
      if (use_imm) return cas_enc::m_circ_imm(name, rt, R_CIRC, imm, vector ? pred_field() : 0);
      return cas_enc::m_circ_reg(name, rt, R_CIRC, R_STEP, vector ? pred_field() : 0);
    end

    // Pointer with an immediate or register step
    begin
      int candidates[$];
      if (vector && chance(40)) candidates.push_back(R_VPTR);
      else begin
        if (!swrites[1]) candidates.push_back(1);
        if (!swrites[4]) candidates.push_back(4);
        if (!swrites[5]) candidates.push_back(5);
      end
      if (candidates.size() == 0 || swrites[candidates[0]]) return cas_enc::nop();
      rb = candidates[range(0, candidates.size()-1)];
      swrites[rb] = 1;
      pointer_uses[rb] += multiplier;
      rt = pick_data(name, store, vector, swrites, vwrites);
      if (rt < 0) return cas_enc::nop();
      if (mode < 55 || name == "SD") begin
        int imm = 0;
        if (chance(70))
          imm = (size >= 8) ? (chance(50) ? 1 : -1) : (chance(50) ? 8 / size : -8 / size);
        return cas_enc::m_imm(name, rt, rb, imm, vector ? pred_field() : 0);
      end
      return cas_enc::m_reg(name, rt, rb, R_STEP, vector ? pred_field() : 0);
    end
  endfunction

  function int pick_data(string name, bit store, bit vector, ref logic [31:0] swrites,
                         ref logic [31:0] vwrites);
    if (vector) return store ? v_source() : v_dest(vwrites);
    if (name == "SD") return 2 * range(5, 12);
    if (name == "LD") return s_pair_dest(swrites);
    return store ? s_source() : s_dest(swrites);
  endfunction

  // --------------------------------------------------------------------------
  // Vector slots
  // --------------------------------------------------------------------------
  function logic [31:0] vector_syllable(int slot, ref logic [31:0] swrites,
                                        ref logic [31:0] vwrites, ref logic [7:0] pwrites);
    string valu[$] = '{
        "VADD",
        "VSUB",
        "VADDS",
        "VSUBS",
        "VMIN",
        "VMAX",
        "VAND",
        "VOR",
        "VXOR",
        "VMOV",
        "VABS",
        "VNEG"
    };
    string shifts[$] = '{"VSHL", "VSRA", "VSRL", "VSHLS"};
    string compares[$] = '{"VCMPEQ", "VCMPLT", "VCMPLE"};
    string reduce[$] = '{"VRADD", "VRMAX", "VRMAXI"};
    string macs[$] = '{"VMUL", "VMAC", "VMSU", "VCMUL", "VCMAC", "VCMULJ", "VCMACJ"};
    string rounds[$] = '{"VMULR", "VCMULR"};
    string perms[$] = '{"VILV", "VDILV", "VCILV", "VCDILV", "VROT", "VSPLAT", "VPERM", "VREV"};
    string packs[$] = '{"VPACK8", "VPACK6", "VPACK4"};
    string unpacks[$] = '{"VUNPK8", "VUNPK6", "VUNPK4"};
    int choice;
    int pred;
    int vd;
    string name;

    if (slot == 0 && fft_share > 0 && chance(fft_share)) return fft_syllable(vwrites);
    if (slot == 0 && vextr_v0_share > 0 && chance(vextr_v0_share)) begin
      int rd = s_dest(swrites);
      if (rd < 0) return cas_enc::nop();
      return cas_enc::v0("VEXTR", rd, v_source(), 0, range(0, 7), pred_field());
    end
    choice = range(0, 99);
    pred   = pred_field();
    if (choice < 22) begin
      name = valu[range(0, valu.size()-1)];
      vd   = v_dest(vwrites);
      if (name inside {"VMOV", "VABS", "VNEG"})
        return cas_enc::v(slot, name, vd, v_source(), 0, 0, pred);
      return cas_enc::v(slot, name, vd, v_source(), v_source(), 0, pred);
    end
    if (choice < 28) begin
      vd = v_dest(vwrites);
      return cas_enc::v(slot, shifts[range(0, 3)], vd, v_source(), 0, range(0, 15), pred);
    end
    if (choice < 32) begin
      vd = v_dest(vwrites);
      return cas_enc::v(slot, "VSEL", vd, v_source(), v_source(), 0, pred);
    end
    if (choice < 37) begin
      int pd = p_dest(pwrites);
      if (pd < 0) return cas_enc::nop();
      return cas_enc::v(slot, compares[range(0, 2)], pd, v_source(), v_source(), 0, pred);
    end
    if (choice < 41) begin
      vd = v_dest(vwrites);
      if (chance(50)) return cas_enc::v(slot, "VBCAST", vd, s_source(), 0, 0, pred);
      return cas_enc::vmovi(slot, vd, range(-512, 511), pred);
    end
    if (choice < 45) begin
      int rd = s_dest(swrites);
      name = reduce[range(0, 2)];
      return cas_enc::v(slot, name, rd, v_source(), 0, 0, pred);
    end

    // Slot-specific work
    if (slot == 0) begin
      if (choice < 53) return vvacs_syllable(swrites, vwrites);
      if (choice < 75) begin
        vd = v_dest(vwrites, 1);
        return cas_enc::v0(macs[range(0, macs.size()-1)], vd, v_source(), v_source(), 0, pred);
      end
      if (choice < 82) begin
        vd = v_dest(vwrites);
        return cas_enc::v0("VRND", vd, 2 * range(0, 15), 0, range(0, 15), pred);
      end
      if (choice < 92 || !build_m) begin
        vd = v_dest(vwrites);
        return cas_enc::v0(rounds[range(0, 1)], vd, v_source(), v_source(), range(0, 15), pred);
      end
      vd = v_dest(vwrites);
      return cas_enc::v0("VEXT", vd, v_source(), v_source(), range(0, 15), range(0, 7));
    end
    if (choice < 65) begin
      name = perms[range(0, perms.size()-1)];
      vd   = v_dest(vwrites);
      if (name inside {"VILV", "VDILV", "VCILV", "VCDILV"})
        return cas_enc::v1(name, vd, v_source(), v_source(), range(0, 1), pred);
      if (name inside {"VROT", "VSPLAT"})
        return cas_enc::v1(name, vd, v_source(), 0, range(0, 7), pred);
      return cas_enc::v1(name, vd, v_source(), v_source(), 0, pred);
    end
    if (choice < 70) begin
      int rd = s_dest(swrites);
      return cas_enc::v1("VEXTR", rd, v_source(), 0, range(0, 7), pred);
    end
    if (choice < 74) begin
      vd = v_dest(vwrites);
      return cas_enc::v1("VINS", vd, s_source(), 0, range(0, 7), pred);
    end
    if (choice < 82) begin
      vd = v_dest(vwrites);
      return cas_enc::v1(packs[range(0, 2)], vd, v_source(), v_source(), range(0, 15), pred);
    end
    if (choice < 90 || !build_m) begin
      vd = v_dest(vwrites);
      return cas_enc::v1(unpacks[range(0, 2)], vd, v_source(), range(0, 1), range(0, 15), pred);
    end
    vd = v_dest(vwrites);
    return cas_enc::v1(chance(50) ? "VACSF" : "VACSB", vd, v_source(), s_source(), 0, pred);
  endfunction

  // VVACS with its old registers and soft bits often taken from recent
  // destinations, so that every source meets its producer at some distance
  function logic [31:0] vvacs_syllable(ref logic [31:0] swrites, ref logic [31:0] vwrites);
    int vd = v_dest(vwrites, 1);
    int rdec;
    int va;
    if (vd < 0) return cas_enc::nop();
    v_history.push_front(vd + 1);
    if (v_history.size() > HISTORY) void'(v_history.pop_back());
    rdec = s_dest(swrites, 16);
    if (rdec < 0) return cas_enc::nop();
    case (range(0, 2))
      0:       va = v_source();
      1:       va = v_source() - 4;
      default: va = range(0, 27);
    endcase
    if (va < 0 || va > 27) va = range(0, 27);
    return cas_enc::vvacs(vd, va, s_source(), rdec, range(0, 3));
  endfunction

  // VFFT4 with its pairs often taken from recent destinations, and now and
  // then overlapping its own destination
  function int even_source();
    return v_source() & ~1;
  endfunction

  function logic [31:0] fft_syllable(ref logic [31:0] vwrites);
    int vd = v_dest(vwrites, 1);
    int va = even_source();
    int vb = even_source();
    if (vd < 0) return cas_enc::nop();
    v_history.push_front(vd + 1);
    if (v_history.size() > HISTORY) void'(v_history.pop_back());
    if (chance(15)) va = vd;
    else if (chance(15)) vb = vd;
    return cas_enc::vfft4(vd, va, vb, range(0, 1), range(0, 1), range(0, 3), pred_field());
  endfunction

  // Sources moved to full scale by a saturating shift, one register then
  // moved by up to 300, then both halves and a twiddle product of one output
  function void fft_edge_bundles();
    int va = 2 * range(0, 15);
    int vb = chance(20) ? va : 2 * range(0, 15);
    int temp = (va + 2 + 2 * range(0, 12)) % 32;
    int first = 2 * range(0, 15);
    int second = 2 * range(0, 15);
    int direction = range(0, 1);
    int shift = range(0, 3);
    while (temp == vb || temp == vb + 1) temp = (temp + 2) % 32;
    prog.add(cas_enc::v0("VSHLS", va, va, 0, 15));
    prog.add(cas_enc::v1("VSHLS", va + 1, va + 1, 0, 15));
    prog.stop();
    if (vb != va) begin
      prog.add(cas_enc::v0("VSHLS", vb, vb, 0, 15));
      prog.add(cas_enc::v1("VSHLS", vb + 1, vb + 1, 0, 15));
      prog.stop();
    end
    if (chance(50)) begin
      int part = chance(50) ? va + range(0, 1) : vb + range(0, 1);
      prog.one(cas_enc::u("MOVI", R_SCRATCH, range(-300, 300)));
      prog.one(cas_enc::v0("VBCAST", temp, R_SCRATCH, 0));
      prog.one(cas_enc::v1("VADDS", part, part, temp));
    end
    prog.one(cas_enc::vfft4(first, va, vb, 0, direction, shift, pred_field()));
    prog.one(cas_enc::vfft4(second, va, vb, 1, chance(80) ? direction : 1 - direction, shift,
                            pred_field()));
    if (chance(50)) prog.one(cas_enc::v0("VCMULR", range(0, 31), first + 1, temp, 15, pred_field()));
    v_history.push_front(first + 1);
    v_history.push_front(second);
    while (v_history.size() > HISTORY) void'(v_history.pop_back());
    bundle_done();
  endfunction

  // Old metrics moved next to 2^15 or 2^16, then one or two VVACS on them
  function void vvacs_wrap_bundles();
    int va = range(0, 27);
    int temp = va + range(1, 3);
    int centre = chance(70) ? 32'h8000 : 0;
    int vd = 2 * range(0, 15);
    prog.one(cas_enc::u("MOVI", R_SCRATCH, centre + range(-400, 400)));
    prog.add(cas_enc::v0("VSRA", va, va, 0, range(6, 8)));
    prog.add(cas_enc::v1("VSRA", va + 4, va + 4, 0, range(6, 8)));
    prog.stop();
    prog.one(cas_enc::v0("VBCAST", temp, R_SCRATCH, 0));
    prog.add(cas_enc::v0("VADD", va, va, temp));
    prog.add(cas_enc::v1("VADD", va + 4, va + 4, temp));
    prog.stop();
    prog.one(cas_enc::vvacs(vd, va, s_source(), range(16, 26), range(0, 3)));
    if (vd <= 27 && chance(50))
      prog.one(cas_enc::vvacs(2 * range(0, 15), vd, s_source(), range(16, 26), range(0, 3)));
    v_history.push_front(vd);
    if (v_history.size() > HISTORY) void'(v_history.pop_back());
    bundle_done();
  endfunction

  // --------------------------------------------------------------------------
  // Bundles
  // --------------------------------------------------------------------------
  // One bundle of one to five syllables in a random order. A scalar syllable
  // given in forced_scalar takes the S slot.
  function void random_bundle(bit use_forced = 0, logic [31:0] forced_scalar = '0,
                              string ref_label = "", fix_e ref_kind = FIX_B);
    logic [31:0] swrites = '0;
    logic [31:0] vwrites = '0;
    logic [7:0] pwrites = '0;
    logic [31:0] syllables[$];
    int forced_index = -1;
    bit slots[5];
    int count = 0;
    reload_worn_pointers();
    // Protected registers count as written so that no syllable picks them
    swrites[R_DESC] = 1;
    swrites[R_STEP] = 1;
    swrites[R_BREV_STEP] = 1;
    for (int index = 27; index < 32; index++) swrites[index] = 1;
    swrites[R_CIRC] = 0;
    foreach (slots[index]) slots[index] = chance(50);
    if (use_forced) slots[0] = 1;
    foreach (slots[index]) count += slots[index];
    if (count == 0) slots[range(0, 4)] = 1;
    if (use_forced) begin
      syllables.push_back(forced_scalar);
      forced_index = 0;
    end else if (slots[0]) begin
      syllables.push_back(scalar_syllable(swrites, pwrites));
    end
    if (slots[1]) syllables.push_back(ls_syllable(swrites, vwrites));
    if (slots[2]) syllables.push_back(ls_syllable(swrites, vwrites));
    if (slots[3]) syllables.push_back(vector_syllable(0, swrites, vwrites, pwrites));
    if (slots[4]) syllables.push_back(vector_syllable(1, swrites, vwrites, pwrites));
    // Several NOPs replace syllables that found no free register; keep one
    for (int index = syllables.size() - 1; index >= 0; index--) begin
      if (syllables[index] == cas_enc::nop() && index != forced_index && syllables.size() > 1) begin
        bit other_nop = 0;
        foreach (syllables[other])
        if (other != index && syllables[other][30:28] == 3'd0) other_nop = 1;
        if (other_nop) begin
          syllables.delete(index);
          if (forced_index > index) forced_index--;
        end
      end
    end
    // Shuffle
    for (int index = syllables.size() - 1; index > 0; index--) begin
      int other = range(0, index);
      logic [31:0] swap = syllables[index];
      syllables[index] = syllables[other];
      syllables[other] = swap;
      if (forced_index == index) forced_index = other;
      else if (forced_index == other) forced_index = index;
    end
    foreach (syllables[index]) begin
      if (index == forced_index && ref_label != "")
        prog.add_ref(syllables[index], ref_label, ref_kind);
      else prog.add(syllables[index]);
    end
    prog.stop();
    bundle_done();
  endfunction

  // Forward branch labels are placed after a bundle count. The engines seen
  // at the branch meet those of the fall-through path at its label.
  function void bundle_done();
    for (int index = pending_label.size() - 1; index >= 0; index--) begin
      pending_count[index]--;
    end
    for (int index = pending_label.size() - 1; index >= 0; index--) begin
      if (pending_count[index] <= 0) begin
        prog.label($sformatf("fwd_%0d", pending_label[index]));
        qpp_merge(pending_view[index]);
        pending_label.delete(index);
        pending_count.delete(index);
        pending_view.delete(index);
      end
    end
  endfunction

  function void flush_labels();
    foreach (pending_label[index]) begin
      prog.label($sformatf("fwd_%0d", pending_label[index]));
      qpp_merge(pending_view[index]);
    end
    pending_label.delete();
    pending_count.delete();
    pending_view.delete();
  endfunction

  function void branch_bundle();
    string conditions[$] = '{
        "BEQ",
        "BNE",
        "BLT",
        "BGE",
        "BLTU",
        "BGEU",
        "BEQ.T",
        "BNE.T",
        "BLT.T",
        "BGE.T",
        "BLTU.T",
        "BGEU.T"
    };
    int id;
    labels++;
    id = labels;
    pending_label.push_back(id);
    pending_count.push_back(range(1, 3) + 1);
    pending_view.push_back(qpp_here());
    if (chance(15)) begin
      random_bundle(1, cas_enc::j("J", 0), $sformatf("fwd_%0d", id), FIX_J);
    end else begin
      random_bundle(1, cas_enc::b(
                    conditions[range(0, conditions.size()-1)], s_source(), s_source(), 0),
                    $sformatf("fwd_%0d", id), FIX_B);
    end
  endfunction

  // Hardware loop with a body of random bundles
  function void loop_bundle(int loop, int depth);
    int plain_counts[$] = '{0, 1, 2, 3, 4};
    int element_counts[$] = '{0, 1, 5, 8, 13, 3, 16};
    bit element = chance(40);
    int count = element ? element_counts[range(0, 6)] : plain_counts[range(0, 4)];
    int trips = element ? (count + 7) / 8 : count;
    string end_label = new_label("loop_end");
    int body = range(1, 4);
    bit shared_end = (loop == 0 && chance(30));
    int saved_multiplier = multiplier;
    if (chance(50)) begin
      prog.li(R_COUNT, 32'(count));
      random_bundle(1, cas_enc::loopr(loop, element, R_COUNT, 0), end_label, FIX_END);
    end else begin
      random_bundle(1, cas_enc::loopi(loop, element, count, 0), end_label, FIX_END);
    end
    multiplier = multiplier * ((trips < 1) ? 1 : trips);
    for (int index = 0; index < body; index++) begin
      if (loop == 0 && (shared_end ? index == body - 1 : chance(20))) begin
        void'(loop_nested(shared_end ? end_label : ""));
        if (shared_end) break;
      end else begin
        body_bundle();
      end
    end
    prog.label(end_label);
    multiplier = saved_multiplier;
  endfunction

  function void body_bundle();
    if (qpp_share > 0 && chance(qpp_body_share)) qpp_quiet_bundle(1);
    else random_bundle();
  endfunction

  function string loop_nested(string end_label);
    int count = range(0, 4);
    bit element = chance(40);
    int body = range(1, 3);
    string label = (end_label == "") ? new_label("inner_end") : end_label;
    int saved_multiplier = multiplier;
    if (element) count = range(0, 20);
    random_bundle(1, cas_enc::loopi(1, element, count, 0), label, FIX_END);
    multiplier = multiplier * (element ? (count + 7) / 8 + 1 : count + 1);
    for (int index = 0; index < body; index++) body_bundle();
    if (end_label == "") prog.label(label);
    multiplier = saved_multiplier;
    return label;
  endfunction

  // A bundle that faults or traps, preceded by the skip distance for the handler
  function void fault_bundle();
    int kind = range(0, 5);
    planned_traps++;
    case (kind)
      0: begin
        prog.one(cas_enc::u("MOVI", R_SKIP, 0));
        random_bundle(1, cas_enc::trap(range(0, 4095)));
      end
      1: begin
        prog.li(R_ADDR, 32'h4002);
        fault_access("LW");
      end
      2: begin
        prog.li(R_ADDR, chance(50) ? 32'h000A_0000 : cas_pkg::ITCM_BASE);
        fault_access("LW");
      end
      3: begin
        prog.li(R_ADDR, cas_pkg::ITCM_BASE + 32'h10);
        fault_access("SW");
      end
      4: begin
        prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h1000);
        fault_access("LW");
      end
      default: begin
        // MPU register write beside a DTCM access
        prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h41F0);
        prog.one(cas_enc::u("MOVI", R_SKIP, 8));
        prog.add(cas_enc::m_imm("SW", 0, R_ADDR, 0));
        prog.add(cas_enc::m_imm("LW", 10, 1, 0));
        prog.stop();
        bundle_done();
      end
    endcase
  endfunction

  function void fault_access(string name);
    logic [31:0] word = cas_enc::m_imm(name, (name == "LW") ? 10 : 11, R_ADDR, 0);
    int extra = range(0, 2);
    prog.one(cas_enc::u("MOVI", R_SKIP, 4 * (extra + 1)));
    prog.add(word);
    if (extra > 0) prog.add(cas_enc::v0("VADD", range(0, 31), v_source(), v_source()));
    if (extra > 1) prog.add(cas_enc::i("ADDI", 12, s_source(), 1));
    prog.stop();
    bundle_done();
  endfunction

  function void illegal_bundle();
    int kind = range(0, 13);
    logic [31:0] words[$];
    planned_traps++;
    if (fft_share > 0 && chance(30)) kind = 20;
    case (kind)
      0:  words = '{cas_enc::r("ADD", 10, 11, 12), cas_enc::r("SUB", 13, 11, 12)};
      1:  words = '{cas_enc::r("ADD", 10, 11, 12), cas_enc::v0("VRADD", 10, 1, 0)};
      2:  words = '{{1'b0, 3'd1, 6'h07, 22'd0}};
      3:  words = '{{1'b0, 3'd4, 6'h01, 22'd0}};
      4:  words = '{cas_enc::m_imm("LD", 11, 1, 0)};
      5:  words = '{cas_enc::v0("VMAC", 3, 1, 2)};
      6:  words = '{cas_enc::nop() | 32'h0000_0100};
      7:  words = '{cas_enc::loopi(0, 0, 3, 1)};
      8:  words = '{cas_enc::csrw(10, cas_pkg::CSR_CYCLE)};
      9:  words = '{cas_enc::m_imm("LW", 1, 1, 0)};
      10: words = '{cas_enc::m_reg("SD", 10, 1, R_STEP)};
      12: begin
        // VVACS with an odd pair, an upper old register past v31 or bit 2 set
        case (range(0, 2))
          0:       words = '{cas_enc::vvacs(2 * range(0, 15) + 1, range(0, 27), 10, 20, range(0, 3))};
          1:       words = '{cas_enc::vvacs(2 * range(0, 15), range(28, 31), 10, 20, range(0, 3))};
          default: words = '{cas_enc::vvacs(2 * range(0, 15), range(0, 27), 10, 20, range(4, 7))};
        endcase
      end
      13: begin
        // VVACS beside another write of one of its three destinations
        int vd = 2 * range(0, 15);
        int rdec = range(16, 26);
        words.push_back(cas_enc::vvacs(vd, range(0, 27), s_source(), rdec, range(0, 3)));
        case (range(0, 3))
          0:       words.push_back(cas_enc::v1("VMOV", vd, v_source(), 0));
          1:       words.push_back(cas_enc::m_imm("VLD", vd + 1, 1, 0));
          2:       words.push_back(cas_enc::i("ADDI", rdec, s_source(), 1));
          default: words.push_back(cas_enc::m_imm("LW", rdec, 4, 0));
        endcase
      end
      20: begin
        // VFFT4 with an odd register, or beside another write of its pair
        int vd = 2 * range(0, 15);
        int va = 2 * range(0, 15);
        int vb = 2 * range(0, 15);
        case (range(0, 4))
          0: vd++;
          1: va++;
          2: vb++;
          default: ;
        endcase
        words.push_back(cas_enc::vfft4(vd, va, vb, range(0, 1), range(0, 1), range(0, 3),
                                       range(0, 7)));
        if (!vd[0] && !va[0] && !vb[0]) begin
          if (chance(50)) words.push_back(cas_enc::v1("VMOV", vd + range(0, 1), v_source(), 0));
          else words.push_back(cas_enc::m_imm("VLD", vd + range(0, 1), 1, 0));
        end
      end
      default: begin
        if (!build_m) words = '{cas_enc::v1("VACSF", 3, 1, 10)};
        else
          words = '{
              cas_enc::m_imm("LW", 10, 1, 0),
              cas_enc::m_imm("LW", 11, 4, 0),
              cas_enc::m_imm("LW", 12, 5, 0)
          };
      end
    endcase
    if (kind == 6 && chance(50)) begin
      // Five syllables without a stop bit
      prog.one(cas_enc::u("MOVI", R_SKIP, 20));
      for (int index = 0; index < 5; index++) prog.raw(cas_enc::v1("VMOV", index, index, 0));
      bundle_done();
      return;
    end
    prog.one(cas_enc::u("MOVI", R_SKIP, 4 * words.size()));
    foreach (words[index]) prog.add(words[index]);
    prog.stop();
    bundle_done();
  endfunction

  // --------------------------------------------------------------------------
  // QPP engines
  // --------------------------------------------------------------------------
  // The generator follows both engines along the path it writes and knows
  // the outcome of every access it places, so a faulting access is announced
  // through r27 like any planned fault. Where paths meet at a branch label,
  // or an access runs in a loop body, an engine may stop being followed
  // field by field. It is then kept SURE, when every access passes whatever
  // its mask and however often it runs, or LOST. A LOST engine takes only
  // readbacks, accesses with no enabled lane and setups, and a full setup
  // makes it known again. A random predicate is used only where no mask
  // could change the outcome.
  //
  // Start values come from a table in the data area at QPP_TABLE, which no
  // generated store reaches. Windows lie in areas that the program leaves
  // alone: above the data area and below the interrupt stack, around the DMA
  // buffers of the interrupt tests, and in the upper half of the build M DTCM.
  localparam logic [31:0] QPP_TABLE = 32'h0000_1000;
  localparam int QPP_TABLE_SLOTS = 256;

  typedef struct {
    logic [31:0] base;
    int          k;
    int          e;
    int          p[8];
    int          h[8];
  } qpp_state_t;

  typedef struct {
    int k;
    int f1;
    int f2;
  } qpp_code_t;

  typedef enum int {
    QPP_EXACT,
    QPP_SURE,
    QPP_LOST
  } qpp_known_e;

  // What is known of both engines at one point of the program. The family
  // bit marks P and H taken from a start sequence and since moved only by
  // accesses, which keeps every lane below K and the residues apart.
  typedef struct {
    qpp_state_t engine[2];
    qpp_known_e known [2];
    bit         family[2];
  } qpp_view_t;

  qpp_state_t         qpp_engine    [2];
  qpp_known_e         qpp_known     [2];
  bit                 qpp_family    [2];
  qpp_view_t          pending_view  [$];
  int                 skip_depth;
  int                 qpp_table_used;
  bit                 mpu_enabled;
  logic        [31:0] mpu_first     [16];
  logic        [31:0] mpu_last      [16];
  bit                 mpu_on_region [16];
  logic        [ 2:0] mpu_sup       [16];

  // Outcome counts of the placed accesses, QPP bundles placed in a branch
  // shadow and accesses placed in loop bodies
  int                 qpp_accesses;
  int                 qpp_faults    [int];
  int                 qpp_shadowed;
  int                 qpp_looped;

  function void qpp_start();
    foreach (qpp_engine[engine]) begin
      qpp_engine[engine].base = '0;
      qpp_engine[engine].k    = 0;
      qpp_engine[engine].e    = 0;
      foreach (qpp_engine[engine].p[lane_index]) begin
        qpp_engine[engine].p[lane_index] = 0;
        qpp_engine[engine].h[lane_index] = 0;
      end
      qpp_known[engine]  = QPP_EXACT;
      qpp_family[engine] = 0;
    end
    qpp_table_used = 0;
  endfunction

  // Block sizes and coefficients of the turbo decoder's interleaver table
  function qpp_code_t qpp_code();
    qpp_code_t codes[$] = '{'{40, 3, 10}, '{1008, 55, 84}, '{1024, 31, 64}, '{6144, 263, 480}};
    int last = build_m ? 3 : 2;
    return codes[range(0, last)];
  endfunction

  static function int qpp_pi(qpp_code_t code, longint index);
    longint k = code.k;
    longint value = (longint'(code.f1) * index + longint'(code.f2) * index * index) % k;
    return int'((value < 0) ? value + k : value);
  endfunction

  static function int qpp_mod(longint value, int k);
    longint result = value % longint'(k);
    return int'((result < 0) ? result + k : result);
  endfunction

  // Areas that hold windows, first byte and size
  function void qpp_areas(output logic [31:0] starts[$], output logic [31:0] sizes[$]);
    starts = '{32'h8000, 32'hC000};
    sizes  = '{32'h2000, 32'h2000};
    if (build_m) begin
      starts.push_back(32'h1_0000);
      sizes.push_back(32'h1_0000);
    end
  endfunction

  // Free area for a window of 8K bytes, or 0 when none is large enough
  function logic [31:0] qpp_window(int k);
    logic [31:0] starts[$];
    logic [31:0] sizes[$];
    int span = 8 * k - 6;
    int picks[$];
    qpp_areas(starts, sizes);
    foreach (starts[index]) if (int'(sizes[index]) >= span) picks.push_back(index);
    if (picks.size() == 0) return '0;
    begin
      int index = picks[range(0, picks.size() - 1)];
      int slack = (int'(sizes[index]) - span) / 2;
      return starts[index] + 32'(2 * range(0, (slack > 64) ? 64 : slack));
    end
  endfunction

  // Ascending, descending or stride-8 start values of one code
  function qpp_state_t qpp_valid_state();
    qpp_code_t code = qpp_code();
    qpp_state_t state;
    int kind = range(0, 99);
    int x = range(0, code.k - 1);
    state.k    = code.k;
    state.base = qpp_window(code.k);
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      longint index = x + lane_index;
      if (kind < 45) begin
        state.p[lane_index] = qpp_pi(code, index);
        state.h[lane_index] = qpp_mod(8 * code.f1 + 16 * longint'(code.f2) * index + 64 * code.f2,
                                      code.k);
        state.e = qpp_mod(128 * code.f2, code.k);
      end else if (kind < 70) begin
        state.p[lane_index] = qpp_pi(code, index);
        state.h[lane_index] = qpp_mod(64 * code.f2 - 8 * code.f1 - 16 * longint'(code.f2) * index,
                                      code.k);
        state.e = qpp_mod(128 * code.f2, code.k);
      end else begin
        state.p[lane_index] = qpp_mod(index, code.k);
        state.h[lane_index] = 8;
        state.e = 0;
      end
    end
    return state;
  endfunction

  // A state that fails one check: odd BASE, P not below K, a repeated
  // residue, a window past the DTCM end, or a window across an MPU boundary
  function qpp_state_t qpp_invalid_state();
    qpp_state_t state = qpp_valid_state();
    logic [31:0] top = build_m ? cas_pkg::DTCM_SIZE_M : cas_pkg::DTCM_SIZE_N;
    int lane_index = range(0, 7);
    int kind = range(0, mpu_enabled ? 4 : 3);
    case (kind)
      0: state.base |= 32'd1;
      1: state.p[lane_index] = range(state.k, 8191);
      2: begin
        int other = (lane_index + range(1, 7)) % 8;
        int moved = state.p[other] + 8 * range(-2, 2);
        state.p[lane_index] = (moved >= 0 && moved < state.k) ? moved : state.p[other];
      end
      3: begin
        case (range(0, 2))
          0: state.base = top - 32'(8 * state.k) + 32'(2 * range(4, 200));
          1: state.base = 32'hFFFF_0000 + 32'(2 * range(0, 1000));
          default: state.base = cas_pkg::ITCM_BASE + 32'(2 * range(0, 1000));
        endcase
      end
      default: begin
        // Across the end of the middle region, clear of the start value table
        longint boundary = longint'(mpu_last[2]) + 1;
        longint base = boundary - 8 * longint'(range(1, state.k - 1));
        if (base < longint'(QPP_TABLE) + 32 * QPP_TABLE_SLOTS) state.base |= 32'd1;
        else state.base = 32'(base) & ~32'd1;
      end
    endcase
    return state;
  endfunction

  function bit qpp_mpu_ok(logic [31:0] first, logic [31:0] last, bit store);
    if (!mpu_enabled) return 1;
    for (int region = 0; region < 16; region++) begin
      if (!mpu_on_region[region]) continue;
      if (first < mpu_first[region] || last > mpu_last[region]) continue;
      if (mpu_sup[region][store ? 1 : 0]) return 1;
    end
    return 0;
  endfunction

  // Cause of an access with the given lane mask, 0 when it passes
  function int qpp_state_outcome(qpp_state_t state, logic [7:0] mask, bit store);
    logic [7:0] residues = '0;
    longint last = longint'(state.base) + 8 * longint'(state.k) - 7;
    logic [31:0] top = build_m ? cas_pkg::DTCM_SIZE_M : cas_pkg::DTCM_SIZE_N;
    if (mask == 0) return 0;
    if (state.base[0]) return 4;
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      if (!mask[lane_index]) continue;
      if (state.p[lane_index] >= state.k || residues[state.p[lane_index]%8]) return 11;
      residues[state.p[lane_index]%8] = 1'b1;
    end
    if (last >= longint'(top)) return store ? 6 : 5;
    if (!qpp_mpu_ok(state.base, 32'(last), store)) return store ? 6 : 5;
    return 0;
  endfunction

  function int qpp_outcome(int engine, logic [7:0] mask, bit store);
    return qpp_state_outcome(qpp_engine[engine], mask, store);
  endfunction

  function void qpp_advance(int engine, int times);
    for (int count = 0; count < times; count++) begin
      for (int lane_index = 0; lane_index < 8; lane_index++) begin
        int k = qpp_engine[engine].k;
        int index = qpp_engine[engine].p[lane_index] + qpp_engine[engine].h[lane_index];
        int step = qpp_engine[engine].h[lane_index] + qpp_engine[engine].e;
        qpp_engine[engine].p[lane_index] = ((index >= k) ? index - k : index) % 8192;
        qpp_engine[engine].h[lane_index] = ((step >= k) ? step - k : step) % 8192;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Engines on more than one path
  // --------------------------------------------------------------------------
  function qpp_view_t qpp_here();
    qpp_view_t view;
    foreach (view.known[engine]) begin
      view.engine[engine] = qpp_engine[engine];
      view.known[engine]  = qpp_known[engine];
      view.family[engine] = qpp_family[engine];
    end
    return view;
  endfunction

  // Every access to the engine passes, with any mask and any number of times
  function bit qpp_view_sure(qpp_view_t view, int engine);
    case (view.known[engine])
      QPP_SURE: return 1;
      QPP_EXACT:
      return view.family[engine] && qpp_state_outcome(view.engine[engine], 8'hFF, 0) == 0 &&
          qpp_state_outcome(view.engine[engine], 8'hFF, 1) == 0;
      default: return 0;
    endcase
  endfunction

  function bit qpp_sure(int engine);
    return qpp_view_sure(qpp_here(), engine);
  endfunction

  static function bit qpp_same(qpp_state_t first, qpp_state_t second);
    if (first.base != second.base || first.k != second.k || first.e != second.e) return 0;
    foreach (first.p[lane_index]) begin
      if (first.p[lane_index] != second.p[lane_index]) return 0;
      if (first.h[lane_index] != second.h[lane_index]) return 0;
    end
    return 1;
  endfunction

  // The engines of another path that reaches the current point
  function void qpp_merge(qpp_view_t other);
    qpp_view_t here = qpp_here();
    for (int engine = 0; engine < 2; engine++) begin
      if (here.known[engine] == QPP_EXACT && other.known[engine] == QPP_EXACT &&
          here.family[engine] == other.family[engine] &&
          qpp_same(here.engine[engine], other.engine[engine]))
        continue;
      qpp_known[engine] = (qpp_view_sure(here, engine) && qpp_view_sure(other, engine)) ?
          QPP_SURE : QPP_LOST;
    end
  endfunction

  // --------------------------------------------------------------------------
  // QPP bundles
  // --------------------------------------------------------------------------
  // One bundle of QPP syllables and random V0, V1 and scalar syllables. The
  // registers in reserved stay untouched by the random syllables.
  function void qpp_bundle(logic [31:0] qpp_words[$], logic [31:0] sreserved,
                           logic [31:0] vreserved, bit use_forced = 0,
                           logic [31:0] forced_scalar = '0, string ref_label = "",
                           int skip = -1);
    logic [31:0] swrites = sreserved;
    logic [31:0] vwrites = vreserved;
    logic [7:0] pwrites = '0;
    logic [31:0] syllables[$];
    int forced_index = -1;
    swrites[R_DESC]      = 1;
    swrites[R_STEP]      = 1;
    swrites[R_BREV_STEP] = 1;
    for (int index = 27; index < 32; index++) swrites[index] = 1;
    foreach (qpp_words[index]) begin
      logic [31:0] word = qpp_words[index];
      if (word[27:22] inside {6'h10, 6'h16, 6'h17}) vwrites[word[21:17]] = 1;
      if (word[27:22] == 6'h15) begin
        swrites[word[21:17]]   = 1;
        swrites[word[21:17]+1] = 1;
      end
      syllables.push_back(word);
    end
    if (use_forced) begin
      forced_index = syllables.size();
      syllables.push_back(forced_scalar);
    end else if (chance(30)) begin
      syllables.push_back(scalar_syllable(swrites, pwrites));
    end
    if (chance(50)) syllables.push_back(vector_syllable(0, swrites, vwrites, pwrites));
    if (chance(50)) syllables.push_back(vector_syllable(1, swrites, vwrites, pwrites));
    for (int index = syllables.size() - 1; index > 0; index--) begin
      int other = range(0, index);
      logic [31:0] swap = syllables[index];
      syllables[index] = syllables[other];
      syllables[other] = swap;
      if (forced_index == index) forced_index = other;
      else if (forced_index == other) forced_index = index;
    end
    if (skip >= 0) prog.one(cas_enc::u("MOVI", R_SKIP, 4 * syllables.size() + skip));
    foreach (syllables[index]) begin
      if (index == forced_index && ref_label != "")
        prog.add_ref(syllables[index], ref_label, FIX_B);
      else prog.add(syllables[index]);
    end
    prog.stop();
    if (in_shadow()) qpp_shadowed++;
  endfunction

  // Inside the shadow of a forward branch whose label is not placed yet
  function bit in_shadow();
    return pending_label.size() > 0 || skip_depth > 0;
  endfunction

  // Table entry, vector loads and the three setups in a random order
  function void qpp_setup(int engine, qpp_state_t state, bit family);
    logic [31:0] table_addr = QPP_TABLE + 32'(32 * qpp_table_used);
    int index_reg = range(0, 31);
    int step_reg = (index_reg + range(1, 31)) % 32;
    logic [31:0] descriptor = {3'(range(0, 7)), 13'(state.e), 3'(range(0, 7)), 13'(state.k)};
    int order[$] = '{0, 1, 2};
    logic [31:0] vreserved = '0;
    logic [31:0] sreserved = '0;
    bit sync = chance(10);
    qpp_table_used++;
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      logic [15:0] index_lane = {3'(range(0, 7)), 13'(state.p[lane_index])};
      logic [15:0] step_lane = {3'(range(0, 7)), 13'(state.h[lane_index])};
      int word = int'(table_addr >> 2) + lane_index / 2;
      dtcm_words[word][16*(lane_index%2)+:16]   = index_lane;
      dtcm_words[word+4][16*(lane_index%2)+:16] = step_lane;
    end
    prog.li(R_ADDR, table_addr);
    prog.one(cas_enc::m_imm("VLD", index_reg, R_ADDR, 1));
    prog.one(cas_enc::m_imm("VLD", step_reg, R_ADDR, 0));
    prog.li(R_SCRATCH, state.base);
    prog.li(R_COUNT, descriptor);
    vreserved[index_reg] = 1;
    vreserved[step_reg]  = 1;

    // A rewrite of TRAP_TVEC with its own value beside one setup makes that
    // bundle a synchronizing write
    if (sync) begin
      prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h5010);
      prog.li(31, handler_pc);
    end
    for (int index = 2; index > 0; index--) begin
      int other = range(0, index);
      int swap = order[index];
      order[index] = order[other];
      order[other] = swap;
    end
    foreach (order[position]) begin
      logic [31:0] words[$];
      case (order[position])
        0: words.push_back(cas_enc::qsetb(engine, R_SCRATCH, R_COUNT));
        1: words.push_back(cas_enc::qsetp(engine, index_reg));
        default: words.push_back(cas_enc::qseth(engine, step_reg));
      endcase
      if (sync && position == 0) words.push_back(cas_enc::m_imm("SW", 31, R_ADDR, 0));
      else if (chance(25)) words.push_back(qpp_readback(1 - engine, vreserved));
      qpp_bundle(words, sreserved, vreserved);
    end
    qpp_engine[engine] = state;
    qpp_known[engine]  = QPP_EXACT;
    qpp_family[engine] = family;
  endfunction

  // Vector destinations avoid the registers in reserved, which hold start
  // values not yet taken or the destination of an access in the bundle
  function logic [31:0] qpp_readback(int engine, logic [31:0] reserved = '0);
    int vt = range(0, 31);
    while (reserved[vt]) vt = (vt + 1) % 32;
    case (range(0, 2))
      0: return cas_enc::qgetb(2 * range(5, 12), engine);
      1: return cas_enc::qgetp(vt, engine);
      default: return cas_enc::qgeth(vt, engine);
    endcase
  endfunction

  function void qpp_count(int cause);
    qpp_accesses++;
    qpp_faults[cause] = qpp_faults.exists(cause) ? qpp_faults[cause] + 1 : 1;
  endfunction

  // One gather or scatter. A known mask is set through p7 when the outcome
  // depends on it, and a LOST engine gets a mask of 0, which passes. A fault
  // or TRAP in the shadow of a branch is taken only when the branch falls
  // through, so it is counted apart from the planned traps.
  function void qpp_access(int engine);
    bit store = chance(40);
    bit sure = qpp_sure(engine);
    bit lost = (qpp_known[engine] == QPP_LOST);
    bit shadow = in_shadow();
    int cause = (sure || lost) ? 0 : qpp_outcome(engine, 8'hFF, store);
    int pred = 0;
    logic [7:0] mask = 8'hFF;
    int data_reg = store ? v_source() : range(0, 31);
    logic [31:0] words[$];
    int flush = range(0, 99);
    if (lost || (cause == 0 ? chance(10) : chance(40))) begin
      if (lost) mask = 8'h00;
      else
        mask = (cause == 0 || chance(15)) ? (chance(50) ? 8'h00 : 8'(range(0, 255))) :
            8'(range(1, 255));
      prog.one(cas_enc::u("MOVI", R_SCRATCH, int'(mask)));
      prog.one(cas_enc::pmov(7, R_SCRATCH));
      pred = 7;
    end else if (cause == 0) begin
      pred = pred_field();
    end
    if (pred == 7 && !lost) cause = qpp_outcome(engine, mask, store);
    qpp_count(cause);
    words.push_back(store ? cas_enc::vstq(data_reg, engine, pred) :
                    cas_enc::vldq(data_reg, engine, pred));
    if (chance(30)) words.push_back(qpp_readback(1 - engine, 32'd1 << data_reg));
    if (cause != 0) begin
      if (shadow) shadow_traps++;
      else planned_traps++;
      qpp_bundle(words, '0, '0, 0, '0, "", 0);
      return;
    end
    if (flush < 20) begin
      // Branch over one bundle, taken or not, mispredicted or not. The
      // bundle passed over may hold QPP work of its own.
      string label = new_label("qpp_branch");
      string conditions[$] = '{"BEQ", "BNE", "BLTU", "BEQ.T", "BNE.T", "BGEU.T"};
      qpp_view_t taken;
      qpp_bundle(words, '0, '0, 1,
                 cas_enc::b(conditions[range(0, conditions.size() - 1)], s_source(), s_source(), 0),
                 label);
      qpp_passed(engine);
      taken = qpp_here();
      skip_depth++;
      if (chance(50)) qpp_quiet_bundle(0);
      else random_bundle();
      skip_depth--;
      prog.label(label);
      qpp_merge(taken);
      return;
    end
    if (flush < 30) begin
      if (shadow) shadow_traps++;
      else planned_traps++;
      prog.one(cas_enc::u("MOVI", R_SKIP, 0));
      qpp_bundle(words, '0, '0, 1, cas_enc::trap(range(0, 4095)));
    end else begin
      qpp_bundle(words, '0, '0);
    end
    qpp_passed(engine);
  endfunction

  // Engine after a committed access
  function void qpp_passed(int engine);
    if (qpp_known[engine] == QPP_EXACT) qpp_advance(engine, 1);
  endfunction

  // One bundle of QPP work that cannot fault, for a branch shadow or a loop
  // body. An access goes only to an engine that passes it on every path. In
  // a loop body that is a SURE engine, and an engine followed exactly before
  // the loop is kept SURE after it, because the trips of a body are not
  // counted.
  function void qpp_quiet_bundle(bit in_loop);
    int engine = range(0, 1);
    bit store = chance(40);
    bit sure = qpp_sure(engine);
    bit passes = sure || (!in_loop && qpp_known[engine] == QPP_EXACT &&
                          qpp_outcome(engine, 8'hFF, store) == 0);
    logic [31:0] words[$];
    if (passes && chance(80)) begin
      int data_reg = store ? v_source() : range(0, 31);
      words.push_back(store ? cas_enc::vstq(data_reg, engine, pred_field()) :
                      cas_enc::vldq(data_reg, engine, pred_field()));
      if (chance(30)) words.push_back(qpp_readback(1 - engine, 32'd1 << data_reg));
      qpp_count(0);
      if (in_loop) begin
        qpp_known[engine] = QPP_SURE;
        qpp_looped++;
      end else begin
        qpp_passed(engine);
      end
    end else begin
      words.push_back(qpp_readback(engine));
    end
    qpp_bundle(words, '0, '0);
    bundle_done();
  endfunction

  // Element loop of known trips around an access that passes on every trip
  function void qpp_loop(int engine);
    int counts[$] = '{0, 1, 3, 5, 8, 13, 16};
    int count = counts[range(0, counts.size() - 1)];
    int trips = (count + 7) / 8;
    bit store = chance(40);
    int data_reg = store ? v_source() : range(0, 31);
    string end_label = new_label("qpp_loop_end");
    int saved_multiplier = multiplier;
    logic [31:0] words[$];
    flush_labels();
    if (!qpp_sure(engine)) begin
      qpp_access(engine);
      return;
    end
    qpp_count(0);
    qpp_looped++;
    words.push_back(store ? cas_enc::vstq(data_reg, engine, pred_field()) :
                    cas_enc::vldq(data_reg, engine, pred_field()));
    if (chance(50)) begin
      // Register count, so the first body bundle may be aligned with a stale mask
      prog.li(R_COUNT, 32'(count));
      prog.add_ref(cas_enc::loopr(0, 1, R_COUNT, 0), end_label, FIX_END);
      prog.stop();
    end else begin
      prog.add_ref(cas_enc::loopi(0, 1, count, 0), end_label, FIX_END);
      prog.stop();
    end
    multiplier = multiplier * ((trips < 1) ? 1 : trips);
    qpp_bundle(words, '0, '0);
    for (int index = range(0, 2); index > 0; index--) body_bundle();
    prog.label(end_label);
    multiplier = saved_multiplier;
    if (qpp_known[engine] == QPP_EXACT) qpp_advance(engine, trips);
  endfunction

  // Illegal forms, none of which changes an engine
  function void qpp_illegal();
    logic [31:0] words[$];
    int engine = range(0, 1);
    flush_labels();
    planned_traps++;
    case (range(0, 6))
      0: words = '{cas_enc::vldq(range(0, 31), engine), cas_enc::vstq(range(0, 31), 1 - engine)};
      1: words = '{cas_enc::vldq(range(0, 31), engine), cas_enc::m_imm("LW", 10, 1, 0)};
      2: words = '{cas_enc::m_imm("VST", range(0, 31), R_VPTR, 0), cas_enc::vstq(1, engine)};
      3: words = '{cas_enc::qsetp(engine, range(0, 31)), qpp_readback(engine)};
      4: words = '{cas_enc::qgetb(2 * range(5, 12) + 1, engine)};
      5: begin
        case (range(0, 2))
          0: words = '{cas_enc::vldq(range(0, 31), engine) | (32'd1 << range(3, 5))};
          1: words = '{cas_enc::q("VSTQ", range(0, 31), range(1, 31), 0, engine)};
          default: words = '{cas_enc::q("QSETP", range(0, 31), 0, 0, engine, range(1, 7))};
        endcase
      end
      default: words = '{cas_enc::v0("VEXTR", range(10, 26), range(0, 31), 0, range(8, 15))};
    endcase
    prog.one(cas_enc::u("MOVI", R_SKIP, 4 * words.size()));
    foreach (words[index]) prog.add(words[index]);
    prog.stop();
  endfunction

  // One step of QPP work in the random stream. Setups, readbacks and
  // accesses that pass may fall in the shadow of an earlier branch. A LOST
  // engine is mostly set up again before it is used.
  function void qpp_block();
    int engine = range(0, 1);
    int choice = range(0, 99);
    if (qpp_table_used >= QPP_TABLE_SLOTS && choice < 35) choice = 35;
    if (qpp_table_used < QPP_TABLE_SLOTS && qpp_known[engine] == QPP_LOST && choice >= 35 &&
        choice < 78 && chance(75))
      choice = 0;
    if (choice < 25) qpp_setup(engine, qpp_valid_state(), 1);
    else if (choice < 35) qpp_setup(engine, qpp_invalid_state(), 0);
    else if (choice < 70) qpp_access(engine);
    else if (choice < 78) qpp_loop(engine);
    else if (choice < 92) qpp_bundle('{qpp_readback(engine)}, '0, '0);
    else qpp_illegal();
    bundle_done();
  endfunction

  // --------------------------------------------------------------------------
  // Whole program
  // --------------------------------------------------------------------------
  function void prologue();
    logic [31:0] handler;
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();

    // Trap handler: step EPC over the faulting bundle by r27 bytes and return
    prog.label("handler");
    handler = prog.here();
    handler_pc = handler;
    if (ecc_handler) begin
      prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_SP, 1));
      prog.one(cas_enc::m_imm("SW", R_ADDR, R_SP, -1));
      prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h5000 + 32'(cas_pkg::TRAP_CAUSE));
      prog.one(cas_enc::m_imm("LW", R_SCRATCH, R_ADDR, 0));
      prog.one(cas_enc::u("MOVI", R_ADDR, int'(cas_pkg::CAUSE_DATA_ERROR)));
      prog.add_ref(cas_enc::b("BEQ", R_SCRATCH, R_ADDR, 0), "ecc_error", FIX_B);
      prog.stop();
    end
    prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h5000);
    prog.one(cas_enc::m_imm("LW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::r("ADD", R_SCRATCH, R_SCRATCH, R_SKIP));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::rett());
    if (ecc_handler) begin
      prog.label("ecc_error");
      prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h5000 + 32'(cas_pkg::TRAP_TVAL));
      prog.one(cas_enc::m_imm("LW", R_SCRATCH, R_ADDR, 0));
      prog.one(cas_enc::m_imm("LW", R_SCRATCH, R_SP, 1));
      prog.one(cas_enc::m_imm("LW", R_ADDR, R_SP, -1));
      prog.one(cas_enc::rett());
    end

    prog.label("start");
    if (ecc_handler) prog.li(R_SP, ECC_SAVE);
    prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h5010);
    prog.li(R_SCRATCH, handler);
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h500C);
    prog.one(cas_enc::u("MOVI", R_SCRATCH, 1));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    if (mpu_random) mpu_prologue();

    // Pointers and steps
    foreach (pointer_uses[index]) pointer_uses[index] = 0;
    reload_pointer(1);
    reload_pointer(4);
    reload_pointer(5);
    reload_pointer(R_VPTR);
    reload_pointer(R_CIRC);
    reload_pointer(R_BREV);
    prog.li(R_DESC, {16'h0100, 16'h6000});
    prog.li(R_STEP, 32'(8 * (chance(50) ? range(1, 4) : -range(1, 4))));
    prog.li(R_BREV_STEP, 32'd1 << range(0, 6));
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));

    // Register contents from the data area
    for (int index = 0; index < 32; index += 2) begin
      prog.add(cas_enc::m_imm("VLD", index, 1, 1));
      prog.add(cas_enc::m_imm("VLD", index + 1, 4, 1));
      prog.stop();
    end
    for (int index = 10; index < 27; index++) prog.one(cas_enc::m_imm("LW", index, 5, 1));
    for (int index = 1; index < 8; index++) prog.one(cas_enc::pmov(index, 10 + index));
    reload_pointer(1);
    reload_pointer(4);
    reload_pointer(5);
  endfunction

  // One MPU region written by the core
  function void mpu_region(int region, logic [31:0] base, logic [31:0] limit, bit enable,
                           logic [2:0] sup, logic [23:0] user);
    mpu_first[region] = {base[31:6], 6'd0};
    mpu_last[region]  = {limit[31:6], 6'h3F};
    mpu_on_region[region] = enable;
    mpu_sup[region]   = sup;
    prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h4100 + 32'(16 * region));
    prog.li(R_SCRATCH, {base[31:6], 5'd0, enable});
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 1));
    prog.li(R_SCRATCH, {limit[31:6], 6'd0});
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 1));
    prog.li(R_SCRATCH, {29'd0, sup});
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 1));
    prog.li(R_SCRATCH, {8'd0, user});
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
  endfunction

  // The DTCM is split at two random granules into three regions, a fourth
  // read-only region overlaps them and a fifth is left disabled. Every user
  // domain may read and write the data, so the host can read it back.
  function void mpu_prologue();
    logic [31:0] top = build_m ? cas_pkg::DTCM_SIZE_M : cas_pkg::DTCM_SIZE_N;
    logic [31:0] first = 32'(64 * range(1, 255));
    logic [31:0] second = first + 32'(64 * range(1, 511));
    logic [31:0] overlap = 32'(64 * range(0, 511));
    mpu_region(0, cas_pkg::ITCM_BASE, cas_pkg::ITCM_BASE + cas_pkg::ITCM_SIZE - 32'd64, 1, 3'b101,
               24'o00000000);
    mpu_region(1, 32'h0, first - 32'd64, 1, 3'b011, 24'o33333333);
    mpu_region(2, first, second - 32'd64, 1, chance(50) ? 3'b111 : 3'b011, 24'o77777777);
    mpu_region(3, second, top - 32'd64, 1, 3'b011, 24'o33333333);
    mpu_region(4, overlap, overlap + 32'h1000, 1, 3'b001, 24'o11111111);
    mpu_region(5, 32'h0, top - 32'd64, 0, 3'b000, 24'o00000000);
    prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h4000);
    prog.one(cas_enc::u("MOVI", R_SCRATCH, 1));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    mpu_enabled = 1;
  endfunction

  // --------------------------------------------------------------------------
  // Interrupt handler
  // --------------------------------------------------------------------------
  // One vector for faults and interrupts. Faults step EPC over the faulting
  // bundle by r27 bytes as in the plain prologue. An interrupt saves r28 to
  // r31, EPC, STATUS and CAUSE on a stack at r0, which no generated syllable
  // writes, so the handler can be nested. Branch tests compare with r0 because
  // no register holds zero: a shifted flag is 0 or all ones, and r0 lies
  // between the two.
  //
  // r0 points at the top word of the stack. A push claims its word before it
  // writes it and a pop reads its word before it releases it, because an
  // entry between the two bundles stacks its frame just above r0. A word
  // released before its load could be overwritten by a nested frame, and a
  // saved STATUS lost that way can leave IE set after the restore, so that a
  // further entry overwrites the restored EPC.
  static function void skip_unless(cas_prog p, int bit_index, string label);
    p.one(cas_enc::i("SLLI", 28, 31, 31 - bit_index));
    p.one(cas_enc::i("SRAI", 28, 28, 31));
    p.add_ref(cas_enc::b("BGEU", R_SP, 28, 0), label, FIX_B);
    p.stop();
  endfunction

  static function void push(cas_prog p, int rt);
    p.one(cas_enc::i("ADDI", R_SP, R_SP, 4));
    p.one(cas_enc::m_imm("SW", rt, R_SP, 0));
  endfunction

  static function void pop(cas_prog p, int rd);
    p.one(cas_enc::m_imm("LW", rd, R_SP, 0));
    p.one(cas_enc::i("ADDI", R_SP, R_SP, -4));
  endfunction

  // Empty stack, with the first push landing on IRQ_STACK
  static function void stack_init(cas_prog p);
    p.li(R_SP, IRQ_STACK - 32'd4);
  endfunction

  static function void irq_handler(cas_prog p, string prefix = "");
    logic [31:0] trap_page = cas_pkg::CTRL_BASE + 32'h5000;
    logic [31:0] irq_page = cas_pkg::CTRL_BASE + 32'h6000;
    p.label({prefix, "handler"});
    push(p, 31);
    push(p, 30);
    p.li(30, trap_page + 32'(cas_pkg::TRAP_CAUSE));
    p.one(cas_enc::m_imm("LW", 31, 30, 0));
    p.add_ref(cas_enc::b("BLTU", R_SP, 31, 0), {prefix, "irq_entry"}, FIX_B);
    p.stop();
    pop(p, 30);
    pop(p, 31);

    // Fault or TRAP
    p.li(R_ADDR, trap_page);
    p.one(cas_enc::m_imm("LW", R_SCRATCH, R_ADDR, 0));
    p.one(cas_enc::r("ADD", R_SCRATCH, R_SCRATCH, R_SKIP));
    p.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    p.one(cas_enc::rett());

    // Interrupt: save, then r31 = CAUSE and r29 = the source's bit
    p.label({prefix, "irq_entry"});
    push(p, 29);
    push(p, 28);
    p.li(30, trap_page);
    p.one(cas_enc::m_imm("LW", 29, 30, 3));
    push(p, 29);
    p.one(cas_enc::m_imm("LW", 28, 30, 0));
    push(p, 28);
    push(p, 31);
    p.one(cas_enc::i("ANDI", 31, 31, 31));
    p.one(cas_enc::u("MOVI", 29, 1));
    p.one(cas_enc::r("SLL", 29, 29, 31));

    // Action word of the source
    p.one(cas_enc::i("SLLI", 31, 31, 2));
    p.one(cas_enc::u("MOVI", 28, int'(IRQ_ACTIONS)));
    p.one(cas_enc::r("ADD", 30, 31, 28));
    p.one(cas_enc::m_imm("LW", 31, 30, 0));
    p.li(30, irq_page);

    // Clear, mask, nest
    skip_unless(p, 0, {prefix, "irq_no_clear"});
    p.one(cas_enc::m_imm("SW", 29, 30, 0));
    p.label({prefix, "irq_no_clear"});
    skip_unless(p, 1, {prefix, "irq_no_mask"});
    p.one(cas_enc::i("ADDI", 30, 30, int'(cas_pkg::IRQ_ENABLE)));
    p.one(cas_enc::m_imm("LW", 28, 30, 0));
    p.one(cas_enc::r("OR", 28, 28, 29));
    p.one(cas_enc::r("XOR", 28, 28, 29));
    p.one(cas_enc::m_imm("SW", 28, 30, 0));
    p.label({prefix, "irq_no_mask"});
    skip_unless(p, 2, {prefix, "irq_no_nest"});
    p.li(30, trap_page + 32'(cas_pkg::TRAP_STATUS));
    p.one(cas_enc::m_imm("LW", 28, 30, 0));
    p.one(cas_enc::i("ORI", 28, 28, 1));
    p.one(cas_enc::m_imm("SW", 28, 30, 0));
    p.label({prefix, "irq_no_nest"});

    // Delay, counted down to r0
    p.one(cas_enc::i("SRLI", 28, 31, 16));
    p.one(cas_enc::r("ADD", 28, 28, R_SP));
    p.add_ref(cas_enc::b("BEQ", 28, R_SP, 0), {prefix, "irq_delay_done"}, FIX_B);
    p.stop();
    p.label({prefix, "irq_delay"});
    p.one(cas_enc::i("ADDI", 28, 28, -1));
    p.add_ref(cas_enc::b("BNE", 28, R_SP, 0), {prefix, "irq_delay"}, FIX_B);
    p.stop();
    p.label({prefix, "irq_delay_done"});

    // Restore STATUS first, so IE is clear for the rest
    p.li(30, trap_page + 32'(cas_pkg::TRAP_STATUS));
    pop(p, 31);
    pop(p, 28);
    p.one(cas_enc::m_imm("SW", 28, 30, -2));
    p.one(cas_enc::m_imm("SW", 31, 30, -1));
    pop(p, 29);
    p.one(cas_enc::m_imm("SW", 29, 30, 0));
    pop(p, 28);
    pop(p, 29);
    pop(p, 30);
    pop(p, 31);
    p.one(cas_enc::rett());
  endfunction

  // Enable and priorities written by the core
  static function void irq_config(cas_prog p, logic [25:0] enable, logic [31:0] prio[4]);
    p.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h6000 + 32'(cas_pkg::IRQ_PRIO));
    foreach (prio[index]) begin
      p.li(R_SCRATCH, prio[index]);
      p.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 1));
    end
    p.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h6000 + 32'(cas_pkg::IRQ_ENABLE));
    p.li(R_SCRATCH, {6'd0, enable});
    p.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
  endfunction

  // --------------------------------------------------------------------------
  // Random programs with interrupts
  // --------------------------------------------------------------------------
  // The prologue sets up the stack, writes an action word for every source
  // and random priorities, and enables a random set of sources. The body
  // re-enables that set now and then, because handlers mask their sources.
  logic [25:0] irq_enable_set;
  logic [31:0] irq_prio_set  [4];
  logic [31:0] irq_action_set[25];

  function void irq_prologue();
    stack_init(prog);
    foreach (irq_action_set[source]) begin
      bit external = (source < 16);
      logic [31:0] action = ACT_CLEAR;
      if (!external || chance(70)) action |= ACT_MASK;
      if (chance(35)) action |= ACT_NEST;
      action |= 32'(range(0, 40)) << 16;
      irq_action_set[source] = action;
      prog.li(R_ADDR, IRQ_ACTIONS + 32'(4 * source));
      prog.li(R_SCRATCH, action);
      prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    end
    foreach (irq_prio_set[index]) begin
      for (int nibble = 0; nibble < 8; nibble++)
      irq_prio_set[index][4*nibble+:4] = chance(10) ? 4'd0 : 4'(range(1, 15));
    end
    irq_prio_set[3] &= 32'hF;
    irq_enable_set = '0;
    for (int source = 0; source < 25; source++) irq_enable_set[source] = chance(80);
    irq_config(prog, irq_enable_set, irq_prio_set);
  endfunction

  function void irq_reenable_bundle();
    prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h6000 + 32'(cas_pkg::IRQ_ENABLE));
    prog.li(R_SCRATCH, {6'd0, irq_enable_set});
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    bundle_done();
  endfunction

  function cas_prog program_random_irq(int bundles);
    prog = new(code_base);
    s_history.delete();
    v_history.delete();
    prologue_irq();
    qpp_start();
    for (int count = 0; count < bundles; count++) begin
      int choice = range(0, 99);
      if (qpp_share > 0 && chance(qpp_share)) begin
        qpp_block();
        continue;
      end
      if (choice < 3) begin
        flush_labels();
        irq_reenable_bundle();
      end else if (choice < 3 + illegal_share) begin
        flush_labels();
        illegal_bundle();
      end else if (choice < 3 + illegal_share + fault_share) begin
        flush_labels();
        fault_bundle();
      end else if (choice < 3 + illegal_share + fault_share + branch_share) begin
        branch_bundle();
      end else if (choice < 3 + illegal_share + fault_share + branch_share + loop_share) begin
        flush_labels();
        loop_bundle(0, 0);
      end else if (choice < 3 + illegal_share + fault_share + branch_share + loop_share +
                   viterbi_share) begin
        flush_labels();
        vvacs_wrap_bundles();
      end else if (choice < 3 + illegal_share + fault_share + branch_share + loop_share +
                   viterbi_share + fft_edge_share) begin
        flush_labels();
        fft_edge_bundles();
      end else begin
        random_bundle();
      end
    end
    flush_labels();
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    return prog;
  endfunction

  // The plain prologue with the interrupt handler in place of the trap
  // handler, and the controller set up before the pointers are loaded
  function void prologue_irq();
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();
    irq_handler(prog);
    handler_pc = prog.addr_of("handler");
    prog.label("start");
    prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h5010);
    prog.li(R_SCRATCH, handler_pc);
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    irq_prologue();
    prog.li(R_ADDR, cas_pkg::CTRL_BASE + 32'h500C);
    prog.one(cas_enc::u("MOVI", R_SCRATCH, 1));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    foreach (pointer_uses[index]) pointer_uses[index] = 0;
    reload_pointer(1);
    reload_pointer(4);
    reload_pointer(5);
    reload_pointer(R_VPTR);
    reload_pointer(R_CIRC);
    reload_pointer(R_BREV);
    prog.li(R_DESC, {16'h0100, 16'h6000});
    prog.li(R_STEP, 32'(8 * (chance(50) ? range(1, 4) : -range(1, 4))));
    prog.li(R_BREV_STEP, 32'd1 << range(0, 6));
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    for (int index = 0; index < 32; index += 2) begin
      prog.add(cas_enc::m_imm("VLD", index, 1, 1));
      prog.add(cas_enc::m_imm("VLD", index + 1, 4, 1));
      prog.stop();
    end
    for (int index = 10; index < 27; index++) prog.one(cas_enc::m_imm("LW", index, 5, 1));
    for (int index = 1; index < 8; index++) prog.one(cas_enc::pmov(index, 10 + index));
    reload_pointer(1);
    reload_pointer(4);
    reload_pointer(5);
  endfunction

  function cas_prog program_random(int bundles);
    prog = new(code_base);
    s_history.delete();
    v_history.delete();
    prologue();
    qpp_start();
    for (int count = 0; count < bundles; count++) random_unit();
    flush_labels();
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    return prog;
  endfunction

  // One unit of the default mix: a QPP block, a fault, a branch, a loop, a
  // VVACS or VFFT4 sequence or a random bundle, appended to prog
  function void random_unit();
    int choice = range(0, 99);
    if (qpp_share > 0 && chance(qpp_share)) begin
      qpp_block();
      return;
    end
    if (choice < illegal_share) begin
      flush_labels();
      illegal_bundle();
    end else if (choice < illegal_share + fault_share) begin
      flush_labels();
      fault_bundle();
    end else if (choice < illegal_share + fault_share + branch_share) begin
      branch_bundle();
    end else if (choice < illegal_share + fault_share + branch_share + loop_share) begin
      flush_labels();
      loop_bundle(0, 0);
    end else if (choice < illegal_share + fault_share + branch_share + loop_share +
                 viterbi_share) begin
      flush_labels();
      vvacs_wrap_bundles();
    end else if (choice < illegal_share + fault_share + branch_share + loop_share +
                 viterbi_share + fft_edge_share) begin
      flush_labels();
      fft_edge_bundles();
    end else begin
      random_bundle();
    end
  endfunction
endclass

// ============================================================================
// cas_tb_tests.svh : top-level test scenarios
// ============================================================================
class cas_tests;
  // Registers kept for the trap handler of directed programs
  localparam int R_ZERO = 24;
  localparam int R_STATUS = 28;
  localparam int R_RETURN = 26;
  localparam int R_SKIP = 27;
  localparam int R_SCRATCH = 29;
  localparam int R_ADDR = 30;

  cas_env env;
  cas_gen gen;
  int     seed;

  // Base of the directed programs that frame() starts, the ITCM unless a
  // test runs them from system memory
  logic [31:0] frame_base = cas_pkg::ITCM_BASE;

  function new(cas_env env, int seed);
    this.env  = env;
    this.seed = seed;
    gen       = new(seed, env.build_m);
  endfunction

  // --------------------------------------------------------------------------
  // SYS page and DTCM error injection from the host
  // --------------------------------------------------------------------------
  task automatic sys_write(logic [11:0] offset, logic [31:0] value, logic [1:0] expected = 2'b00);
    logic [1:0] resp;
    env.host.write32(env.SYS + 32'(offset), value, resp);
    env.expect_equal($sformatf("SYS %03h write response", offset), resp, expected);
  endtask

  // Arms the injection: the next write of the requester stores these flips
  task automatic arm(int requester, logic [38:0] flips);
    sys_write(cas_pkg::SYS_ECC_INJ_DATA, flips[31:0]);
    sys_write(cas_pkg::SYS_ECC_INJ_CTRL, {15'd0, 1'b1, 6'd0, 2'(requester), 1'b0, flips[38:32]});
  endtask

  function logic [38:0] one_flip();
    logic [38:0] flips = '0;
    flips[gen.range(0, 38)] = 1'b1;
    return flips;
  endfunction

  // --------------------------------------------------------------------------
  // Program frame
  // --------------------------------------------------------------------------
  // The handler returns to EPC plus r27. When r26 is not zero it returns to
  // r26 instead, in supervisor mode and domain 0.
  function cas_prog frame();
    cas_prog prog = new(frame_base);
    logic [31:0] handler;
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();
    prog.label("handler");
    handler = prog.here();
    prog.li(R_ADDR, env.TRAP);
    prog.one(cas_enc::m_imm("LW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::r("ADD", R_SCRATCH, R_SCRATCH, R_SKIP));
    prog.add_ref(cas_enc::b("BEQ", R_RETURN, R_ZERO, 0), "handler_store", FIX_B);
    prog.stop();
    prog.one(cas_enc::r("OR", R_SCRATCH, R_RETURN, R_ZERO));
    prog.one(cas_enc::u("MOVI", R_STATUS, 32'h0A));
    prog.one(cas_enc::i("ADDI", R_ADDR, R_ADDR, int'(cas_pkg::TRAP_STATUS)));
    prog.one(cas_enc::m_imm("SW", R_STATUS, R_ADDR, 0));
    prog.one(cas_enc::i("ADDI", R_ADDR, R_ADDR, -int'(cas_pkg::TRAP_STATUS)));
    prog.label("handler_store");
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::rett());
    prog.label("start");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(R_SCRATCH, handler);
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_STATUS));
    prog.one(cas_enc::u("MOVI", R_SCRATCH, 1));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    return prog;
  endfunction

  function void finish(cas_prog prog);
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
  endfunction

  // Load edge values into r10 to r17 and v1 to v6
  function void edge_values(cas_prog prog);
    logic [31:0] values[8] = '{
        32'h0,
        32'h1,
        32'hFFFF_FFFF,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'h0000_FFFF,
        32'h0000_8000,
        32'h0000_7FFF
    };
    foreach (values[index]) prog.li(10 + index, values[index]);
    prog.li(1, 32'h0000_1000);
    for (int index = 1; index <= 6; index++) prog.one(cas_enc::m_imm("VLD", index, 1, 1));
  endfunction

  // Data area with edge lanes at 0x1000
  task automatic edge_data();
    logic [31:0] words[$];
    logic [15:0] lanes[8] = '{
        16'h7FFF,
        16'h8000,
        16'h0000,
        16'hFFFF,
        16'h0001,
        16'h7FFE,
        16'h8001,
        16'h4000
    };
    env.load_random_data(gen);
    for (int vector = 0; vector < 6; vector++) begin
      for (int word = 0; word < 4; word++) begin
        words.push_back({lanes[(2*word+1+vector)%8], lanes[(2*word+vector)%8]});
      end
    end
    env.load_data(32'h1000, words);
  endtask

  // --------------------------------------------------------------------------
  // Scalar slot
  // --------------------------------------------------------------------------
  task automatic scalar_alu();
    cas_prog prog = frame();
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
    int immediates[$] = '{0, 1, -1, 2047, -2048, 255};
    edge_values(prog);
    foreach (alu_r[op]) begin
      for (int a = 0; a < 8; a++) begin
        for (int b = 0; b < 8; b += 3) begin
          prog.one(cas_enc::r(alu_r[op], 20 + (a % 4), 10 + a, 10 + b));
        end
      end
      prog.one(cas_enc::csrr(25, cas_pkg::CSR_STICKY));
      prog.one(cas_enc::csrw(10, cas_pkg::CSR_STICKY));
    end
    foreach (alu_i[op]) begin
      foreach (immediates[index])
      prog.one(cas_enc::i(alu_i[op], 21, 10 + index, immediates[index]));
    end
    for (int amount = 0; amount < 32; amount += 7) begin
      prog.one(cas_enc::i("SLLI", 22, 12, amount));
      prog.one(cas_enc::i("SRLI", 22, 14, amount));
      prog.one(cas_enc::i("SRAI", 22, 14, amount));
    end
    prog.one(cas_enc::u("MOVI", 23, -65536));
    prog.one(cas_enc::u("MOVHI", 23, 16'hBEEF));
    // A saturating add and a CSRW in one bundle: the flag is ORed in after the write
    prog.add(cas_enc::r("ADDS", 20, 13, 13));
    prog.add(cas_enc::v0("VADDS", 7, 1, 1));
    prog.stop();
    prog.add(cas_enc::csrw(10, cas_pkg::CSR_STICKY));
    prog.add(cas_enc::v1("VADDS", 8, 1, 1));
    prog.stop();
    prog.one(cas_enc::csrr(25, cas_pkg::CSR_STICKY));
    finish(prog);
    edge_data();
    env.run_and_compare(prog);
  endtask

  task automatic scalar_branch();
    cas_prog prog = frame();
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
    int pairs[$] = '{10, 10, 10, 11, 11, 10, 12, 13, 13, 12, 14, 11};
    edge_values(prog);
    foreach (conditions[op]) begin
      for (int pair = 0; pair < pairs.size(); pair += 2) begin
        string target = $sformatf("b_%0d_%0d", op, pair);
        prog.add_ref(cas_enc::b(conditions[op], pairs[pair], pairs[pair+1], 0), target, FIX_B);
        prog.add(cas_enc::v0("VADD", 20, 20, 1));
        prog.stop();
        prog.one(cas_enc::i("ADDI", 20, 20, 1));
        prog.label(target);
      end
    end
    // Calls through both forms
    prog.add_ref(cas_enc::j("CALL", 0), "subroutine", FIX_J);
    prog.stop();
    prog.li(22, prog.here() + 32'd16);
    prog.one(cas_enc::r("CALLR", 0, 22, 0));
    prog.one(cas_enc::i("ADDI", 20, 20, 100));
    prog.add_ref(cas_enc::j("J", 0), "after", FIX_J);
    prog.stop();
    prog.label("subroutine");
    prog.one(cas_enc::i("ADDI", 23, 23, 1));
    prog.one(cas_enc::r("JR", 0, 31, 0));
    prog.label("after");
    // A taken branch in the bundle that ends a loop body leaves the count alone
    prog.add_ref(cas_enc::loopi(0, 0, 4, 0), "loop_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::i("ADDI", 24, 24, 1));
    prog.add_ref(cas_enc::b("BEQ", 10, 10, 0), "loop_exit", FIX_B);
    prog.add(cas_enc::v1("VADD", 21, 21, 1));
    prog.stop();
    prog.label("loop_end");
    prog.label("loop_exit");
    finish(prog);
    edge_data();
    env.run_and_compare(prog);
  endtask

  task automatic csr_pred();
    cas_prog prog = frame();
    string plogic[$] = '{"PAND", "POR", "PXOR", "PANDN"};
    edge_values(prog);
    prog.li(20, 32'h0000_00A5);
    prog.li(21, 32'h0000_003C);
    prog.one(cas_enc::pmov(1, 20));
    prog.one(cas_enc::pmov(2, 21));
    prog.one(cas_enc::pmov(0, 21));
    foreach (plogic[op]) begin
      for (int a = 0; a < 3; a++) begin
        prog.one(cas_enc::p(plogic[op], 3 + a, a, 2 - a));
        prog.one(cas_enc::pget(22 + a, 3 + a));
      end
    end
    prog.one(cas_enc::pget(25, 0));
    prog.one(cas_enc::v0("VCMPEQ", 4, 1, 2, 0, 1));
    prog.one(cas_enc::v1("VCMPLT", 5, 1, 2, 0, 0));
    prog.one(cas_enc::v0("VCMPLE", 6, 2, 1, 0, 2));
    prog.one(cas_enc::v1("VSEL", 7, 1, 2, 0, 4));
    prog.one(cas_enc::u("MOVI", 20, 31));
    prog.one(cas_enc::csrw(20, cas_pkg::CSR_STICKY));
    prog.one(cas_enc::csrr(21, cas_pkg::CSR_STICKY));
    prog.one(cas_enc::csrw(0, cas_pkg::CSR_STICKY));
    prog.one(cas_enc::csrr(22, cas_pkg::CSR_STICKY));
    finish(prog);
    edge_data();
    env.run_and_compare(prog);
  endtask

  // --------------------------------------------------------------------------
  // Load-store slots
  // --------------------------------------------------------------------------
  task automatic ls_modes();
    cas_prog prog = frame();
    string loads[$] = '{"LB", "LBU", "LH", "LHU", "LW", "LD"};
    string stores[$] = '{"SB", "SH", "SW", "SD"};
    int sizes[$] = '{1, 1, 2, 2, 4, 8};
    edge_values(prog);
    prog.li(1, 32'h2000);
    prog.li(2, 32'h3000);
    prog.li(3, {16'h0040, 16'h3000});
    prog.li(4, 32'h3800);
    prog.li(5, 32'h0000_0010);
    prog.li(6, 32'hFFFF_FFF8);
    prog.li(7, 32'h0000_0004);

    // Every size with an immediate step, including the extremes of imm7
    foreach (loads[op]) begin
      int imm[3] = '{1, 63, -64};
      foreach (imm[index]) prog.one(cas_enc::m_imm(loads[op], 20, 1, imm[index]));
    end
    foreach (stores[op]) begin
      int size = 1 << op;
      prog.li(1, 32'h2100 + 32'(64 * op));
      prog.one(cas_enc::m_imm(stores[op], 12, 1, 8 / size));
      prog.one(cas_enc::m_reg(stores[op] == "SD" ? "SW" : stores[op], 12, 1, 6));
    end

    // Register step, circular both ways and bit-reversed
    prog.li(1, 32'h2000);
    foreach (loads[op]) prog.one(cas_enc::m_reg(loads[op], 20, 1, 5));
    for (int index = 0; index < 10; index++) prog.one(cas_enc::m_circ_imm("LW", 20, 2, 3));
    for (int index = 0; index < 10; index++) prog.one(cas_enc::m_circ_imm("LH", 20, 2, -5));
    for (int index = 0; index < 6; index++) prog.one(cas_enc::m_circ_reg("VLD", 8, 2, 5, 0));
    for (int index = 0; index < 6; index++) prog.one(cas_enc::m_circ_imm("SW", 13, 2, 7));
    for (int index = 0; index < 16; index++) prog.one(cas_enc::m_brev("LBU", 20, 4, 7));
    for (int index = 0; index < 8; index++) prog.one(cas_enc::m_brev("SB", 14, 4, 7));

    // Unaligned vector accesses and predicated stores
    prog.li(1, 32'h2400);
    prog.li(20, 32'h0000_00C3);
    prog.one(cas_enc::pmov(1, 20));
    for (int offset = 0; offset < 16; offset += 2) begin
      prog.li(8, 32'h2400 + 32'(offset) + 32'(32 * offset));
      prog.one(cas_enc::m_imm("VLD", 9 + offset / 2, 8, 0));
      prog.one(cas_enc::m_imm("VST", 1, 8, 0, (offset / 2) % 2));
      prog.one(cas_enc::m_imm("VLD", 17 + offset / 2, 8, 1, 1));
    end

    // Same-bundle pairs: loads see memory before the stores, LS1 bytes win
    prog.li(1, 32'h2800);
    prog.li(2, 32'h2800);
    prog.li(3, 32'h2802);
    prog.add(cas_enc::m_imm("LW", 20, 1, 0));
    prog.add(cas_enc::m_imm("SW", 12, 2, 0));
    prog.stop();
    prog.add(cas_enc::m_imm("SW", 13, 1, 0));
    prog.add(cas_enc::m_imm("SH", 14, 3, 0));
    prog.stop();
    prog.add(cas_enc::m_imm("LD", 20, 1, 0));
    prog.add(cas_enc::m_imm("LW", 22, 2, 0));
    prog.stop();
    prog.add(cas_enc::m_imm("VST", 3, 1, 0));
    prog.add(cas_enc::m_imm("VST", 4, 3, 0, 1));
    prog.stop();
    prog.add(cas_enc::m_imm("VLD", 25, 1, 0));
    prog.add(cas_enc::m_imm("SB", 15, 2, 0));
    prog.stop();
    finish(prog);
    edge_data();
    env.run_and_compare(prog);
  endtask

  // --------------------------------------------------------------------------
  // Vector slots
  // --------------------------------------------------------------------------
  task automatic vector_ops();
    cas_prog prog = frame();
    string valu[$] = '{"VADD", "VSUB", "VADDS", "VSUBS", "VMIN", "VMAX", "VAND", "VOR", "VXOR"};
    string unary[$] = '{"VABS", "VNEG", "VMOV"};
    string shifts[$] = '{"VSHL", "VSRA", "VSRL", "VSHLS"};
    string macs[$] = '{"VMUL", "VMAC", "VMSU", "VCMUL", "VCMAC", "VCMULJ", "VCMACJ"};
    string perms[$] = '{"VILV", "VDILV", "VCILV", "VCDILV"};
    string packs[$] = '{"VPACK8", "VPACK6", "VPACK4", "VUNPK8", "VUNPK6", "VUNPK4"};
    edge_values(prog);
    prog.li(20, 32'h0000_005A);
    prog.one(cas_enc::pmov(1, 20));
    foreach (valu[op]) begin
      for (int slot = 0; slot < 2; slot++) begin
        prog.one(cas_enc::v(slot, valu[op], 10 + slot, 1 + slot, 2 + slot, 0, slot));
      end
    end
    foreach (unary[op]) prog.one(cas_enc::v(op % 2, unary[op], 12, 2, 0, 0, 0));
    foreach (shifts[op]) begin
      for (int amount = 0; amount < 16; amount += 5) begin
        prog.one(cas_enc::v(amount % 2, shifts[op], 13, 1, 0, amount, 0));
      end
    end
    prog.one(cas_enc::v0("VBCAST", 14, 13, 0, 0, 1));
    prog.one(cas_enc::vmovi(1, 15, -512, 0));
    prog.one(cas_enc::v0("VRADD", 20, 1, 0, 0, 1));
    prog.one(cas_enc::v1("VRMAX", 21, 2, 0, 0, 0));
    prog.one(cas_enc::v0("VRMAXI", 22, 3, 0, 0, 1));
    prog.one(cas_enc::v1("VRMAX", 23, 2, 0, 0, 7));

    // Multiply-accumulate, rounding and saturation
    foreach (macs[op]) prog.one(cas_enc::v0(macs[op], 16, 1, 2, 0, op % 2));
    prog.one(cas_enc::v0("VMAC", 16, 2, 2, 0, 0));
    prog.one(cas_enc::v0("VMAC", 16, 2, 2, 0, 0));
    for (int amount = 0; amount < 16; amount += 5) begin
      prog.one(cas_enc::v0("VRND", 18, 16, 0, amount, 0));
      prog.one(cas_enc::v0("VMULR", 19, 1, 2, amount, 1));
      prog.one(cas_enc::v0("VCMULR", 20, 1, 3, amount, 0));
    end

    // Permutes
    foreach (perms[op])
      for (int h = 0; h < 2; h++) prog.one(cas_enc::v1(perms[op], 21, 1, 2, h, 0));
    for (int sel = 0; sel < 8; sel += 3) begin
      prog.one(cas_enc::v1("VROT", 22, 1, 0, sel, 0));
      prog.one(cas_enc::v1("VSPLAT", 23, 2, 0, sel, 1));
      prog.one(cas_enc::v1("VEXTR", 21, 3, 0, sel, 1));
      prog.one(cas_enc::v1("VINS", 24, 12, 0, sel, 1));
    end
    prog.one(cas_enc::v1("VPERM", 25, 1, 4, 0, 0));
    prog.one(cas_enc::v1("VREV", 26, 2, 0, 0, 1));

    // Pack and unpack at both shift ends
    foreach (packs[op]) begin
      int amounts[3] = '{0, 3, 15};
      foreach (amounts[index]) begin
        prog.one(cas_enc::v1(
                 packs[op], 27, 1 + index, op >= 3 ? index % 2 : 2, amounts[index], index == 1));
      end
    end
    prog.one(cas_enc::v1("VPACK6", 28, 1, 2, 2, 0));
    prog.li(20, 32'h0000_003F);
    prog.one(cas_enc::pmov(2, 20));
    prog.li(1, 32'h2C00);
    prog.one(cas_enc::m_imm("VST", 28, 1, 0, 2));
    prog.one(cas_enc::csrr(25, cas_pkg::CSR_STICKY));
    finish(prog);
    edge_data();
    env.run_and_compare(prog);
  endtask

  task automatic turbo();
    cas_prog prog = frame();
    edge_values(prog);
    if (!env.build_m) begin
      // Build N refuses the turbo opcodes
      illegal_case(prog, '{cas_enc::v1("VACSF", 4, 1, 10)});
      illegal_case(prog, '{cas_enc::v1("VACSB", 4, 1, 10)});
      illegal_case(prog, '{cas_enc::v0("VEXT", 4, 1, 2, 0, 0)});
      finish(prog);
      edge_data();
      env.run_and_compare(prog);
      expect_causes('{1});
      return;
    end
    prog.li(16, {16'd40, 16'hFFF0});
    prog.li(17, {16'h8000, 16'h7FFF});
    prog.li(18, 32'd0);
    // Metrics pinned at saturation go through normalization
    for (int step = 0; step < 8; step++) begin
      prog.add(
          cas_enc::v1(
          step % 2 ? "VACSB" : "VACSF", 8 + step % 2, 1 + step % 6, 16 + step % 3, 0, step % 3 == 2
          ));
      prog.add(cas_enc::v0("VEXT", 10, 1 + step % 6, 2 + step % 5, step % 3, step));
      prog.stop();
    end
    prog.one(cas_enc::v1("VACSF", 11, 8, 17, 0, 0));
    prog.one(cas_enc::v1("VACSB", 12, 11, 17, 0, 0));
    prog.one(cas_enc::csrr(25, cas_pkg::CSR_STICKY));
    finish(prog);
    edge_data();
    env.run_and_compare(prog);
  endtask

  // --------------------------------------------------------------------------
  // Dependency chains at every distance
  // --------------------------------------------------------------------------
  task automatic hazards();
    cas_prog prog = frame();
    edge_values(prog);
    prog.li(1, 32'h2000);
    for (int distance = 1; distance <= 6; distance++) begin
      // Producers of each latency class, consumed after distance bundles
      prog.add(cas_enc::r("MUL", 20, 11 + distance % 4, 13));
      prog.add(cas_enc::m_imm("LW", 21, 1, 1));
      prog.add(cas_enc::v0("VMAC", 20, 1, 2));
      prog.add(cas_enc::v1("VADD", 22, 1, 2));
      prog.stop();
      for (int filler = 1; filler < distance; filler++) prog.one(cas_enc::i("ADDI", 23, 23, 1));
      prog.add(cas_enc::r("ADD", 22, 20, 21));
      prog.add(cas_enc::v0("VADD", 23, 20, 22));
      prog.add(cas_enc::v1("VSUB", 24, 21, 22));
      prog.stop();

      // A load overtaken by a younger write of the same register
      prog.one(cas_enc::m_imm("LW", 18, 1, 1));
      for (int filler = 1; filler < distance; filler++) prog.one(cas_enc::nop());
      prog.one(cas_enc::i("ADDI", 18, 0, distance));
      prog.one(cas_enc::r("ADD", 19, 18, 18));

      // Vector load followed by vector ALU writes of the same register
      prog.one(cas_enc::m_imm("VLD", 26, 1, 1));
      prog.one(cas_enc::v1("VMOV", 26, 3, 0));
      prog.one(cas_enc::v0("VADD", 27, 26, 26));

      // Post-increment feeding the next address
      prog.one(cas_enc::m_imm("LW", 20, 1, 2));
      for (int filler = 1; filler < distance; filler++) prog.one(cas_enc::nop());
      prog.one(cas_enc::m_imm("LW", 21, 1, -1));
    end
    finish(prog);
    edge_data();
    env.run_and_compare(prog);
  endtask

  // --------------------------------------------------------------------------
  // Illegal bundles and traps
  // --------------------------------------------------------------------------
  function void illegal_case(cas_prog prog, logic [31:0] words[$], bit no_stop = 0);
    prog.one(cas_enc::u("MOVI", R_SKIP, 4 * words.size()));
    foreach (words[index]) begin
      if (no_stop) prog.raw(words[index]);
      else prog.add(words[index]);
    end
    if (!no_stop) prog.stop();
  endfunction

  task automatic illegal();
    cas_prog prog = frame();
    edge_values(prog);
    prog.li(1, 32'h2000);
    prog.li(4, 32'h2100);
    prog.li(5, 32'h2200);
    illegal_case(prog, '{cas_enc::r("ADD", 10, 11, 12), cas_enc::r("SUB", 13, 11, 12)});
    illegal_case(prog,
                 '{
                     cas_enc::m_imm("LW", 20, 1, 0),
                     cas_enc::m_imm("LW", 21, 4, 0),
                     cas_enc::m_imm("LW", 22, 5, 0)
                 });
    illegal_case(prog, '{cas_enc::v0("VADD", 1, 2, 3), cas_enc::v0("VSUB", 4, 2, 3)});
    illegal_case(prog, '{cas_enc::v1("VADD", 1, 2, 3), cas_enc::v1("VSUB", 4, 2, 3)});
    illegal_case(prog, '{cas_enc::r("ADD", 20, 11, 12), cas_enc::v0("VRADD", 20, 1, 0)});
    illegal_case(prog, '{cas_enc::v0("VADD", 5, 1, 2), cas_enc::m_imm("VLD", 5, 1, 0)});
    illegal_case(prog, '{cas_enc::p("PAND", 3, 1, 2), cas_enc::v0("VCMPEQ", 3, 1, 2)});
    illegal_case(prog, '{cas_enc::p("PAND", 0, 1, 2), cas_enc::v1("VCMPEQ", 0, 1, 2)});
    illegal_case(prog, '{cas_enc::v0("VMAC", 4, 1, 2), cas_enc::v1("VMOV", 5, 1, 0)});
    illegal_case(prog, '{cas_enc::m_imm("LD", 20, 1, 0), cas_enc::i("ADDI", 21, 0, 1)});
    illegal_case(prog, '{cas_enc::m_imm("LW", 20, 1, 0), cas_enc::m_imm("LW", 21, 1, 0)});
    illegal_case(prog, '{cas_enc::m_imm("LW", 1, 1, 0)});
    illegal_case(prog, '{cas_enc::m_imm("LD", 20, 21, 0)});
    illegal_case(prog, '{cas_enc::m_imm("LD", 21, 1, 0)});
    illegal_case(prog, '{cas_enc::m_reg("SD", 20, 1, 4)});
    illegal_case(prog, '{cas_enc::m_brev("SD", 20, 1, 4)});
    illegal_case(prog, '{cas_enc::m_circ_reg("SW", 20, 2, 4)});
    illegal_case(prog, '{cas_enc::m_imm("LW", 20, 1, 0, 1)});
    illegal_case(prog, '{cas_enc::m(("LW"), 20, 1, 1, 7'b0000001)});
    illegal_case(prog, '{cas_enc::v0("VMAC", 3, 1, 2)});
    illegal_case(prog, '{cas_enc::v0("VRND", 4, 3, 0, 1)});
    illegal_case(prog, '{cas_enc::v0("VABS", 4, 3, 1)});
    illegal_case(prog, '{cas_enc::v0("VSEL", 4, 3, 1, 1)});
    illegal_case(prog, '{cas_enc::v1("VCMPEQ", 8, 3, 1)});
    illegal_case(prog, '{cas_enc::v1("VROT", 4, 3, 0, 8)});
    illegal_case(prog, '{cas_enc::v1("VILV", 4, 3, 0, 2)});
    illegal_case(prog, '{cas_enc::v1("VUNPK8", 4, 3, 2)});
    illegal_case(prog, '{cas_enc::nop() | 32'h0000_0001});
    illegal_case(prog, '{cas_enc::r("ADD", 20, 11, 12) | 32'h0000_0040});
    illegal_case(prog, '{cas_enc::i("SLLI", 20, 11, 32)});
    illegal_case(prog, '{cas_enc::u("MOVHI", 20, 32'h1_0000)});
    illegal_case(prog, '{cas_enc::r("JR", 1, 11, 0)});
    illegal_case(prog, '{cas_enc::i("TRAP", 1, 0, 5)});
    illegal_case(prog, '{cas_enc::csrr(20, 12'h002)});
    illegal_case(prog, '{cas_enc::csrw(20, cas_pkg::CSR_CYCLE)});
    illegal_case(prog, '{cas_enc::pmov(1, 20) | 32'h0000_0080});
    illegal_case(prog, '{cas_enc::loopi(0, 0, 3, 1)});
    illegal_case(prog, '{cas_enc::loopr(1, 1, 20, 0)});
    illegal_case(prog, '{cas_enc::loopr(1, 1, 20, 5) | 32'h0002_0000});
    illegal_case(prog, '{{1'b0, 3'd1, 6'h07, 22'd0}});
    illegal_case(prog, '{{1'b0, 3'd0, 6'h15, 22'd0}});
    illegal_case(prog, '{{1'b0, 3'd2, 6'h1A, 22'd0}});
    illegal_case(prog, '{{1'b0, 3'd3, 6'h19, 22'd0}});
    illegal_case(prog, '{cas_enc::v0("VEXTR", 20, 1, 0, 8)});
    illegal_case(prog, '{{1'b0, 3'd3, 6'h2A, 22'd0}});
    illegal_case(prog, '{{1'b0, 3'd3, 6'h36, 22'd0}});
    for (int cls = 4; cls < 8; cls++) illegal_case(prog, '{{1'b0, 3'(cls), 6'h00, 22'd0}});
    if (!env.build_m) begin
      illegal_case(prog, '{cas_enc::v1("VACSF", 4, 1, 10)});
      illegal_case(prog, '{cas_enc::v1("VACSB", 4, 1, 10)});
      illegal_case(prog, '{cas_enc::v0("VEXT", 4, 1, 2, 0, 0)});
    end
    illegal_case(prog,
                 '{
                     cas_enc::v1("VMOV", 1, 2, 0),
                     cas_enc::nop(),
                     cas_enc::v0("VMOV", 3, 2, 0),
                     cas_enc::m_imm("LW", 20, 1, 0),
                     cas_enc::m_imm("LW", 21, 4, 0)
                 },
                 1);
    finish(prog);
    edge_data();
    env.run_and_compare(prog);
    expect_causes('{1});
  endtask

  task automatic expect_causes(int causes[$]);
    foreach (causes[index]) begin
      env.checks++;
      if (!env.sb.cause_count.exists(causes[index])) begin
        env.error($sformatf("the program raised no trap of cause %0d", causes[index]));
      end
    end
  endtask

  // MISALIGNED at every misaligned offset of sizes 2 to 16. Every second
  // access sits in LS1 behind an aligned load in LS0.
  function void misaligned_sweep(cas_prog prog);
    string loads[4] = '{"LH", "LW", "LD", "VLD"};
    string stores[4] = '{"SH", "SW", "SD", "VST"};
    int alignments[4] = '{2, 4, 8, 2};
    int count = 0;
    for (int kind = 0; kind < 4; kind++) begin
      for (int offset = 0; offset < 16; offset++) begin
        string name = (count % 4 < 2) ? loads[kind] : stores[kind];
        if (offset % alignments[kind] == 0) continue;
        prog.li(R_ADDR, 32'h2000 + 32'(offset));
        if (count % 2 == 0) begin
          prog.one(cas_enc::u("MOVI", R_SKIP, 4));
          prog.one(cas_enc::m_imm(name, 20, R_ADDR, 0));
        end else begin
          prog.one(cas_enc::u("MOVI", R_SKIP, 8));
          prog.add(cas_enc::m_imm("LW", 23, 1, 0));
          prog.add(cas_enc::m_imm(name, 20, R_ADDR, 0));
          prog.stop();
        end
        count++;
      end
    end
  endfunction

  // Each cause with a precise commit, then a double fault
  task automatic traps();
    cas_prog prog = frame();
    logic [31:0] user_code;
    logic [31:0] resume_at;
    edge_values(prog);
    prog.li(1, 32'h2000);
    prog.li(4, 32'h2100);

    // MISALIGNED, LOAD_FAULT, STORE_FAULT with committing neighbours refused
    prog.li(R_ADDR, 32'h2002);
    prog.one(cas_enc::u("MOVI", R_SKIP, 12));
    prog.add(cas_enc::i("ADDI", 20, 20, 1));
    prog.add(cas_enc::m_imm("LW", 21, R_ADDR, 0));
    prog.add(cas_enc::v0("VADD", 7, 1, 2));
    prog.stop();
    misaligned_sweep(prog);
    prog.li(R_ADDR, 32'h000A_0000);
    prog.one(cas_enc::u("MOVI", R_SKIP, 8));
    prog.add(cas_enc::m_imm("SW", 12, 1, 1));
    prog.add(cas_enc::m_imm("LW", 21, R_ADDR, 0));
    prog.stop();
    prog.li(R_ADDR, cas_pkg::ITCM_BASE);
    prog.one(cas_enc::u("MOVI", R_SKIP, 8));
    prog.add(cas_enc::m_imm("SW", 12, R_ADDR, 0));
    prog.add(cas_enc::v1("VMOV", 8, 1, 0));
    prog.stop();
    prog.li(R_ADDR, env.model.dtcm_size - 32'd8);
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::m_imm("VLD", 20, R_ADDR, 0));

    // Faults in both load-store slots: the cause ranked first wins, and LS0
    // wins a tie with its own address. The handler reuses R_ADDR, so it is
    // loaded again before each bundle.
    prog.li(R_ADDR, 32'h2002);
    prog.li(18, 32'h000A_0000);
    prog.one(cas_enc::u("MOVI", R_SKIP, 8));
    prog.add(cas_enc::m_imm("LW", 21, 18, 0));
    prog.add(cas_enc::m_imm("LW", 22, R_ADDR, 0));
    prog.stop();
    prog.li(R_ADDR, 32'h2002);
    prog.one(cas_enc::u("MOVI", R_SKIP, 8));
    prog.add(cas_enc::m_imm("LW", 21, R_ADDR, 0));
    prog.add(cas_enc::m_imm("LW", 22, 18, 0));
    prog.stop();
    prog.li(R_ADDR, 32'h2002);
    prog.li(18, 32'h2006);
    prog.one(cas_enc::u("MOVI", R_SKIP, 8));
    prog.add(cas_enc::m_imm("LW", 21, R_ADDR, 0));
    prog.add(cas_enc::m_imm("LW", 22, 18, 0));
    prog.stop();

    // MMIO_FAULT: debug page, unmapped offset, read-only register, two accesses
    prog.li(R_ADDR, env.DBG);
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::m_imm("LW", 20, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP + 32'h0FF0);
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::m_imm("LW", 20, R_ADDR, 0));
    prog.li(R_ADDR, env.SYS);
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    prog.li(R_ADDR, env.LOOP);
    prog.li(25, env.TRAP + 32'(cas_pkg::TRAP_SCRATCH));
    prog.one(cas_enc::u("MOVI", R_SKIP, 8));
    prog.add(cas_enc::m_imm("LW", 20, R_ADDR, 0));
    prog.add(cas_enc::m_imm("SW", 12, 25, 0));
    prog.stop();
    prog.li(R_ADDR, env.MPU + 32'h01F4);
    prog.one(cas_enc::u("MOVI", R_SKIP, 8));
    prog.add(cas_enc::m_imm("LW", 20, 1, 0));
    prog.add(cas_enc::m_imm("SW", 12, R_ADDR, 0));
    prog.stop();
    prog.one(cas_enc::u("MOVI", 25, 0));

    // Control-register reads and writes that succeed
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_SCRATCH));
    prog.one(cas_enc::m_imm("SW", 13, R_ADDR, 0));
    prog.one(cas_enc::m_imm("LW", 21, R_ADDR, 0));
    prog.li(R_ADDR, env.SYS);
    prog.one(cas_enc::m_imm("LW", 22, R_ADDR, 0));

    // TRAP commits its other syllables and returns after the bundle
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    prog.add(cas_enc::trap(12'h5A5));
    prog.add(cas_enc::v0("VADD", 9, 1, 2));
    prog.add(cas_enc::m_imm("LW", 23, 1, 1));
    prog.stop();

    // FETCH_FAULT by a jump out of the ITCM, back through r26
    resume_at = prog.here() + 32'd16;
    prog.li(R_RETURN, resume_at);
    prog.li(20, 32'h0000_1000);
    prog.one(cas_enc::r("JR", 0, 20, 0));
    if (prog.here() != resume_at)
      env.error($sformatf("traps: return address off by %0d", prog.here() - resume_at));
    prog.one(cas_enc::u("MOVI", R_RETURN, 0));

    // PRIVILEGED from user mode, domain 3, then back to supervisor by a trap
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_STATUS));
    prog.li(20, 32'h0000_0302);
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP);
    user_code = prog.here() + 32'd32;
    prog.li(20, user_code);
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    prog.one(cas_enc::rett());
    while (prog.here() < user_code) prog.one(cas_enc::nop());
    prog.li(R_ADDR, env.LOOP + 32'h8);
    prog.one(cas_enc::m_imm("SW", 13, R_ADDR, 0));
    prog.one(cas_enc::m_imm("LW", 20, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP);
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::m_imm("LW", 20, R_ADDR, 0));
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::rett());
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    resume_at = prog.here() + 32'd12;
    prog.li(R_RETURN, resume_at);
    prog.one(cas_enc::trap(1));
    prog.one(cas_enc::u("MOVI", R_RETURN, 0));

    // Double fault: clear IE and break a bundle rule
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_STATUS));
    prog.one(cas_enc::m_imm("SW", 0, R_ADDR, 0));
    prog.add(cas_enc::i("ADDI", 20, 0, 1));
    prog.add(cas_enc::i("ADDI", 21, 0, 1));
    prog.stop();
    finish(prog);
    edge_data();
    env.run_and_compare(prog);
    expect_causes('{1, 2, 3, 4, 5, 6, 7, 8, 9});
    env.checks++;
    if (!env.model.stopped) env.error("the program did not end in the fault state");
  endtask

  // --------------------------------------------------------------------------
  // MPU
  // --------------------------------------------------------------------------
  function void mpu_region(cas_prog prog, int region, logic [31:0] base, logic [31:0] limit,
                           logic [2:0] sup, logic [23:0] user);
    prog.li(R_ADDR, env.MPU + 32'h100 + 32'(16 * region));
    prog.li(20, {base[31:6], 6'd1});
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 1));
    prog.li(20, {limit[31:6], 6'd0});
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 1));
    prog.li(20, {29'd0, sup});
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 1));
    prog.li(20, {8'd0, user});
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 1));
  endfunction

  task automatic mpu();
    cas_prog prog = frame();
    logic [31:0] denied_code;
    logic [31:0] restore;
    logic [31:0] resume_at;
    edge_values(prog);
    // Code executable for the supervisor and domain 1, data readable and writable
    mpu_region(prog, 0, cas_pkg::ITCM_BASE, cas_pkg::ITCM_BASE + 32'hFFC0, 3'b101, 24'o00000050);
    mpu_region(prog, 1, 32'h0, 32'h7FC0, 3'b011, 24'o00000010);
    mpu_region(prog, 2, 32'h8000, 32'h8000, 3'b011, 24'o00000030);
    prog.li(R_ADDR, env.MPU);
    prog.one(cas_enc::u("MOVI", 20, 1));
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));

    // Allowed accesses, then a store beyond the granule and a crossing load
    prog.li(1, 32'h8030);
    prog.one(cas_enc::m_imm("VLD", 10, 1, 0));
    prog.one(cas_enc::m_imm("VST", 2, 1, 0));
    prog.li(4, 32'h8040);
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::m_imm("SW", 12, 4, 0));
    prog.li(4, 32'h803A);
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::m_imm("VLD", 11, 4, 0));
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::m_imm("VST", 3, 4, 0));

    // A masked tail store that ends at the region limit
    prog.li(20, 32'd3);
    prog.add_ref(cas_enc::loopr(0, 1, 20, 0), "tail_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::m_imm("VST", 4, 4, 0));
    prog.one(cas_enc::m_imm("VLD", 12, 4, 0));
    prog.label("tail_end");
    prog.li(20, 32'h0000_000F);
    prog.one(cas_enc::pmov(1, 20));
    prog.li(4, 32'h8038);
    prog.one(cas_enc::m_imm("VST", 5, 4, 0, 1));

    // Shrinking the code region removes execute from the next granule. The
    // handler returns to a routine before it that widens the region again.
    prog.add_ref(cas_enc::j("J", 0), "shrink", FIX_J);
    prog.stop();
    restore = prog.here();
    prog.li(R_ADDR, env.MPU + 32'h104);
    prog.li(20, cas_pkg::ITCM_BASE + 32'hFFC0);
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    prog.one(cas_enc::u("MOVI", R_RETURN, 0));
    prog.add_ref(cas_enc::j("J", 0), "widened", FIX_J);
    prog.stop();
    prog.label("shrink");
    denied_code = prog.here() + 32'd128;
    denied_code = {denied_code[31:6], 6'd0};
    prog.li(R_RETURN, restore);
    prog.li(R_ADDR, env.MPU + 32'h104);
    prog.li(20, denied_code - 32'd64);
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    while (prog.here() < denied_code + 32'd64) prog.one(cas_enc::i("ADDI", 21, 21, 1));
    prog.label("widened");

    // Domain 1 in user mode reads region 1 and may not write it
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_DOMAIN));
    prog.one(cas_enc::u("MOVI", 20, 1));
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_STATUS));
    prog.li(20, 32'h0000_0102);
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP);
    prog.li(20, prog.here() + 32'd16);
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    prog.one(cas_enc::rett());
    prog.li(1, 32'h0100);
    prog.one(cas_enc::m_imm("LW", 20, 1, 0));
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::m_imm("SW", 20, 1, 0));
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    resume_at = prog.here() + 32'd12;
    prog.li(R_RETURN, resume_at);
    prog.one(cas_enc::trap(2));
    prog.one(cas_enc::u("MOVI", R_RETURN, 0));

    // Leave the MPU off so the host can read every word back
    prog.li(R_ADDR, env.MPU);
    prog.one(cas_enc::m_imm("SW", 0, R_ADDR, 0));
    finish(prog);
    edge_data();
    begin
      logic [31:0] words[$];
      for (int index = 0; index < 32; index++) words.push_back(32'h5A5A_0000 + 32'(index));
      env.load_data(32'h8000, words);
    end
    env.run_and_compare(prog);
    expect_causes('{3, 5, 6});
  endtask

  // --------------------------------------------------------------------------
  // Hardware loops
  // --------------------------------------------------------------------------
  task automatic loops();
    cas_prog prog = frame();
    int counts[5] = '{0, 1, 5, 8, 13};
    edge_values(prog);
    prog.li(1, 32'h2000);

    // Trip counts 0 and 1, plain and element mode, immediate and register
    for (int element = 0; element < 2; element++) begin
      foreach (counts[index]) begin
        string end_label = $sformatf("count_%0d_%0d", element, index);
        prog.li(20, 32'(counts[index]));
        if (index % 2) begin
          prog.add_ref(cas_enc::loopr(0, element, 20, 0), end_label, FIX_END);
          prog.add(cas_enc::v1("VMOV", 9, 1, 0));
        end else begin
          prog.add_ref(cas_enc::loopi(0, element, counts[index], 0), end_label, FIX_END);
        end
        prog.stop();
        prog.add(cas_enc::v0("VADDS", 10, 10, 1));
        prog.add(cas_enc::i("ADDI", 21, 21, 1));
        prog.stop();
        prog.add(cas_enc::m_imm("VST", 10, 1, 1));
        prog.add(cas_enc::v1("VPACK8", 11, 10, 2, 1));
        prog.stop();
        prog.label(end_label);
      end
    end

    // Nested loops ending on one bundle, element mode inside
    prog.add_ref(cas_enc::loopi(0, 0, 3, 0), "nest_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::i("ADDI", 22, 22, 1));
    prog.add_ref(cas_enc::loopi(1, 1, 13, 0), "nest_end", FIX_END);
    prog.stop();
    prog.add(cas_enc::v0("VADD", 12, 12, 1));
    prog.add(cas_enc::m_imm("LW", 23, 1, 1));
    prog.stop();
    prog.label("nest_end");

    // Loop registers written by the core, then the body follows at once
    prog.li(R_ADDR, env.LOOP);
    prog.li(20, prog.here() + 32'd40);
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 1));
    prog.li(20, prog.here() + 32'd32);
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 1));
    prog.one(cas_enc::u("MOVI", 20, 13));
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 1));
    prog.one(cas_enc::u("MOVI", 20, 3));
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 1));
    prog.one(cas_enc::v0("VSUB", 13, 13, 2));
    prog.one(cas_enc::v1("VADD", 14, 14, 1));

    // A loop-register read in the bundle that ends the body sees the old count
    prog.li(R_ADDR, env.LOOP + 32'h18);
    prog.add_ref(cas_enc::loopi(1, 0, 3, 0), "read_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::i("ADDI", 24, 24, 1));
    prog.one(cas_enc::m_imm("LW", 25, R_ADDR, 0));
    prog.label("read_end");
    finish(prog);
    edge_data();
    env.run_and_compare(prog);
  endtask

  // Loop state written by the host before the start
  task automatic loops_host();
    cas_prog prog = new();
    logic [31:0] body;
    prog.li(1, 32'h2000);
    prog.li(2, 32'h1000);
    prog.one(cas_enc::m_imm("VLD", 1, 2, 1));
    body = prog.here();
    prog.one(cas_enc::v0("VADD", 3, 3, 1));
    prog.one(cas_enc::m_imm("VST", 3, 1, 1));
    finish(prog);
    edge_data();
    env.host.poke(env.LOOP + 32'h0, body);
    env.host.poke(env.LOOP + 32'h4, body + 32'd8);
    env.host.poke(env.LOOP + 32'h8, 32'd13);
    env.host.poke(env.LOOP + 32'hC, 32'd3);
    env.model.loop_start[0]  = body;
    env.model.loop_end[0]    = body + 32'd8;
    env.model.loop_count[0]  = 32'd13;
    env.model.loop_active[0] = 1;
    env.model.loop_elem[0]   = 1;
    env.run_and_compare(prog);
  endtask

  // Cycles of nested loops against the model's bundle count
  task automatic loop_overhead();
    cas_prog prog = new();
    int sizes[3] = '{1, 8, 64};
    logic [31:0] marks[$];
    prog.li(1, 32'h2000);
    foreach (sizes[index]) begin
      string outer_end = $sformatf("outer_%0d", index);
      string inner_end = $sformatf("inner_%0d", index);
      prog.one(cas_enc::u("MOVI", 28, 29));
      marks.push_back(prog.here());
      prog.one(cas_enc::csrr(10 + 2 * index, cas_pkg::CSR_CYCLE));
      prog.add_ref(cas_enc::loopi(0, 0, 3, 0), outer_end, FIX_END);
      prog.stop();
      prog.one(cas_enc::i("ADDI", 20, 20, 1));
      prog.add_ref(cas_enc::loopr(1, 1, 28, 0), inner_end, FIX_END);
      prog.stop();
      for (int bundle = 0; bundle < sizes[index]; bundle++) begin
        prog.add(cas_enc::i("ADDI", 21 + bundle % 3, 21 + bundle % 3, 1));
        prog.add(cas_enc::v0("VADD", 2 + bundle % 4, 1, 1));
        prog.add(cas_enc::v1("VSUB", 6 + bundle % 4, 1, 1));
        prog.stop();
      end
      prog.label(inner_end);
      prog.one(cas_enc::i("ADDI", 24, 24, 1));
      prog.label(outer_end);
      marks.push_back(prog.here());
      prog.one(cas_enc::csrr(11 + 2 * index, cas_pkg::CSR_CYCLE));
    end
    finish(prog);
    env.load_random_data(gen);
    foreach (marks[index]) env.sb.mark(marks[index]);
    begin
      bit reached;
      int mark_copy[logic [31:0]][$];
      env.load_program(prog);
      env.run(prog, 200000, reached);
      if (!reached) return;
      mark_copy = env.sb.mark_index;
      env.compare_state();
      foreach (sizes[index]) begin
        logic [31:0] first = marks[2*index];
        logic [31:0] second = marks[2*index+1];
        longint cycles = longint'(env.model.r[11+2*index]) - longint'(env.model.r[10+2*index]);
        longint bundles;
        env.checks++;
        if (!mark_copy.exists(
                first
            ) || !mark_copy.exists(
                second
            ) || mark_copy[first].size() != 1 || mark_copy[second].size() != 1) begin
          env.error($sformatf("loop of %0d bundles: CYCLE reads not seen once each", sizes[index]));
          continue;
        end
        bundles = mark_copy[second][0] - mark_copy[first][0];
        $display("loop_overhead: inner body %0d bundles, %0d bundles in %0d cycles, overhead %0d",
                 sizes[index], bundles, cycles, cycles - bundles);
        if (cycles != bundles)
          env.error($sformatf(
                    "loop of %0d bundles: %0d cycles for %0d bundles, target 0 overhead cycles",
                    sizes[index],
                    cycles,
                    bundles
                    ));
      end
    end
  endtask

  // A loop at the START of the loop buffered before it, whose first bundle
  // falls through to that loop's END. Each body is run after the other, and
  // every run must issue one bundle a cycle from the setup to the exit.
  task automatic loop_same_start();
    int trips[3] = '{4, 16, 100};
    foreach (trips[index]) begin
      for (int body = 1; body <= 2; body++) begin
        cas_prog prog = new();
        logic [31:0] first;
        logic [31:0] second;
        longint cycles;
        longint bundles;
        bit reached;
        for (int bundle = 0; bundle < 16; bundle++) prog.one(cas_enc::i("ADDI", 20, 20, 1));
        first = prog.here();
        prog.one(cas_enc::csrr(10, cas_pkg::CSR_CYCLE));
        prog.add_ref(cas_enc::loopi(0, 0, trips[index], 0), "loop_end", FIX_END);
        prog.stop();
        for (int bundle = 0; bundle < body; bundle++) begin
          prog.one(cas_enc::i("ADDI", 21 + bundle, 21 + bundle, 1));
        end
        prog.label("loop_end");
        second = prog.here();
        prog.one(cas_enc::csrr(11, cas_pkg::CSR_CYCLE));
        prog.one(cas_enc::nop());
        finish(prog);
        env.sb.mark(first);
        env.sb.mark(second);
        env.load_program(prog);
        env.run(prog, 100000, reached);
        if (!reached) return;
        env.compare_state();
        env.checks++;
        if (env.sb.mark_index[first].size() != 1 || env.sb.mark_index[second].size() != 1) begin
          env.error($sformatf("loop of %0d trips over %0d bundles: CYCLE reads not seen once each",
                              trips[index], body));
          continue;
        end
        cycles  = longint'(env.model.r[11]) - longint'(env.model.r[10]);
        bundles = env.sb.mark_index[second][0] - env.sb.mark_index[first][0];
        $display("loop_same_start: %0d trips over %0d bundles, %0d bundles in %0d cycles",
                 trips[index], body, bundles, cycles);
        if (cycles != bundles) begin
          env.error($sformatf("loop of %0d trips over %0d bundles: %0d cycles for %0d bundles",
                              trips[index], body, cycles, bundles));
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  task automatic reset_first_access();
    logic [31:0] data[$];
    logic [1:0] resps[$];
    logic [3:0] strobes[$];
    logic [1:0] resp;
    logic [31:0] value;

    // Block reset: a read and a write in the first cycle after rst_n rises
    @(negedge env.ctl.clk);
    env.ctl.rst_n = 1'b0;
    env.host.vif.idle();
    repeat (6) @(negedge env.ctl.clk);
    env.ctl.rst_n = 1'b1;
    env.host.read_burst(env.SYS + 32'(cas_pkg::SYS_ID), 1, data, resps, 3'd2, 2'd1, 1);
    env.expect_equal("SYS_ID in the first cycle after block reset", {resps[0], data[0]}, {
                     2'b00, cas_pkg::SYS_ID_VALUE});
    @(negedge env.ctl.clk);
    env.ctl.rst_n = 1'b0;
    env.host.vif.idle();
    repeat (6) @(negedge env.ctl.clk);
    env.ctl.rst_n = 1'b1;
    data = '{32'hC0DE_0001};
    strobes = '{4'hF};
    env.host.write_burst(32'h100, data, strobes, resp, 3'd2, 2'd1, 1);
    env.expect_equal("DTCM write in the first cycle after block reset", resp, 2'b00);
    env.host.peek(32'h100, value);
    env.expect_equal("DTCM word written after block reset", value, 32'hC0DE_0001);
    env.model.block_reset();
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal("DBG_STATUS after block reset", value, 32'h1);

    // Core reset: the host access right after CORE_RESET returns to 0
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_CTRL), 32'd1);
    env.host.peek(env.SYS + 32'(cas_pkg::SYS_STATUS), value);
    env.expect_equal("SYS_STATUS in core reset", value & 32'h5, 32'h5);
    env.host.write32(env.SYS + 32'(cas_pkg::SYS_CTRL), 32'd0, resp);
    env.host.read_burst(env.DBG + 32'(cas_pkg::DBG_STATUS), 1, data, resps, 3'd2, 2'd1, 1);
    env.expect_equal("DBG_STATUS in the first cycle after core reset", {resps[0], data[0]}, {
                     2'b00, 32'h1});
    env.host.peek(env.TRAP + 32'(cas_pkg::TRAP_STATUS), value);
    env.expect_equal("TRAP_STATUS after core reset", value, 32'h4);
    env.model.core_reset();

    // A program runs normally afterwards
    begin
      cas_prog prog = new();
      prog.li(1, 32'h100);
      prog.one(cas_enc::m_imm("LW", 10, 1, 1));
      prog.one(cas_enc::i("ADDI", 11, 10, 1));
      prog.one(cas_enc::m_imm("SW", 11, 1, 0));
      finish(prog);
      env.load_random_data(gen);
      env.run_and_compare(prog);
    end
  endtask

  // Host write and read bursts on their own DTCM area while a random program
  // streams loads and stores, so the two requesters meet on the banks. The
  // program makes no QPP accesses, because the host area overlaps a QPP
  // window and the memory above the data area is not loaded.
  task automatic host_traffic();
    cas_prog prog;
    bit reached;
    bit done = 0;
    int rounds = 0;
    gen.qpp_share = 0;
    prog          = gen.program_random(600);
    env.load_random_data(gen);
    env.load_program(prog);
    env.begin_run(prog);
    fork
      begin
        bit left_halt;
        env.wait_stop(200000, left_halt);
        done = 1;
        env.end_run(prog, 200000, left_halt, reached);
      end
      begin
        while (!done) begin
          logic [31:0] words[$];
          logic [31:0] seen[$];
          logic [31:0] base = 32'h8000 + 32'(1024 * (rounds % 8));
          for (int index = 0; index < 32; index++) words.push_back(env.host.next());
          env.host.write_words(base, words);
          env.host.read_words(base, words.size(), seen);
          foreach (words[index]) begin
            env.expect_equal($sformatf("host word %08h in round %0d", base + 32'(4 * index), rounds
                             ), seen[index], words[index]);
          end
          rounds++;
        end
      end
    join
    env.checks++;
    if (rounds < 2) env.error($sformatf("only %0d host rounds ran beside the program", rounds));
    if (reached) env.compare_state();
  endtask

  // Block reset in the middle of host bursts and a running program. The
  // programs make no QPP accesses, because the memory above the data area is
  // not loaded.
  task automatic reset_block_traffic();
    cas_prog prog;
    gen.qpp_share = 0;
    prog          = gen.program_random(400);
    env.load_random_data(gen);
    env.load_program(prog);
    fork
      begin
        bit reached;
        env.run(prog, 100000, reached);
      end
      begin
        logic [31:0] words[$];
        forever env.host.read_words(32'h8000 + 32'(4 * (env.host.next() % 256)), 16, words);
      end
      begin
        repeat (300 + gen.range(0, 400)) @(negedge env.ctl.clk);
      end
    join_any
    disable fork;
    env.block_reset();
    gen           = new(seed + 1, env.build_m);
    gen.qpp_share = 0;
    prog          = gen.program_random(60);
    env.load_random_data(gen);
    env.run_and_compare(prog);
  endtask

  // Core reset while a program without stores runs
  task automatic reset_core_traffic();
    cas_prog prog = frame();
    edge_values(prog);
    prog.li(1, 32'h2000);
    prog.add_ref(cas_enc::loopi(0, 0, 500, 0), "spin_end", FIX_END);
    prog.stop();
    prog.add(cas_enc::m_imm("LW", 20, 1, 1));
    prog.add(cas_enc::v0("VMAC", 4, 1, 2));
    prog.add(cas_enc::i("ADDI", 21, 21, 1));
    prog.stop();
    prog.one(cas_enc::m_imm("VLD", 8, 1, -1));
    prog.label("spin_end");
    finish(prog);
    edge_data();
    env.load_program(prog);
    fork
      begin
        bit reached;
        env.run(prog, 100000, reached);
      end
      begin
        repeat (400 + gen.range(0, 200)) @(negedge env.ctl.clk);
      end
    join_any
    disable fork;
    env.sb.armed = 0;
    env.sb.quiet = 1;
    env.core_reset();
    repeat (4) @(negedge env.ctl.clk);
    env.sb.quiet       = 0;
    env.model.start_pc = prog.base;
    env.model.pc       = prog.base;
    begin
      logic [31:0] value;
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
      env.expect_equal("DBG_STATUS after core reset in mid-program", value, 32'h1);
    end
    env.compare_state();
    env.run_and_compare(prog);
  endtask

  // Core reset while LS0 and LS1 store to one bank, so that LS1 waits for
  // it in every bundle. The waiting store is dropped: each array holds a
  // prefix of its stores, the two within one bundle of each other.
  task automatic reset_core_stores();
    const int WORDS = 200;
    for (int round = 0; round < 4; round++) begin
      cas_prog prog = new();
      logic [31:0] old_words[$];
      logic [31:0] words[2][$];
      int stored[2];
      prog.li(1, 32'h0100_0000 * (round + 1));
      prog.li(10, 32'h3000);
      prog.li(11, 32'h3800);
      prog.add_ref(cas_enc::loopi(0, 0, WORDS, 0), "spin_end", FIX_END);
      prog.stop();
      prog.add(cas_enc::i("ADDI", 1, 1, 1));
      prog.add(cas_enc::m_imm("SW", 1, 10, 1));
      prog.add(cas_enc::m_imm("SW", 1, 11, 1));
      prog.stop();
      prog.label("spin_end");
      finish(prog);
      old_words.delete();
      for (int index = 0; index < WORDS; index++) old_words.push_back(32'hA5A5_0000 + 32'(index));
      env.load_data(32'h3000, old_words);
      env.load_data(32'h3800, old_words);
      env.load_program(prog);
      fork
        begin
          bit reached;
          env.run(prog, 100000, reached);
        end
        begin
          repeat (60 + gen.range(0, 300)) @(negedge env.ctl.clk);
        end
      join_any
      disable fork;
      env.sb.armed = 0;
      env.sb.quiet = 1;
      env.core_reset();
      repeat (4) @(negedge env.ctl.clk);
      env.sb.quiet = 0;

      // Each array is a prefix of the stores followed by the old words
      env.host.read_words(32'h3000, WORDS, words[0]);
      env.host.read_words(32'h3800, WORDS, words[1]);
      for (int a = 0; a < 2; a++) begin
        stored[a] = 0;
        while (stored[a] < WORDS &&
               words[a][stored[a]] == 32'h0100_0000 * (round + 1) + 32'(stored[a])) begin
          stored[a]++;
        end
        for (int index = stored[a]; index < WORDS; index++) begin
          env.checks++;
          if (words[a][index] != old_words[index]) begin
            env.error($sformatf("round %0d: array %0d word %0d holds %h after %0d stores",
                                round, a, index, words[a][index], stored[a]));
            break;
          end
        end
      end
      $display("reset_core_stores: round %0d, %0d and %0d words stored", round, stored[0],
               stored[1]);
      env.checks++;
      if (stored[0] - stored[1] > 1 || stored[1] - stored[0] > 1) begin
        env.error($sformatf("round %0d: LS0 stored %0d words and LS1 %0d", round, stored[0],
                            stored[1]));
      end
      if (stored[0] == 0 || stored[0] == WORDS) begin
        env.error($sformatf("round %0d: the core reset did not land inside the loop", round));
      end

      // The model takes the DTCM as the core left it
      env.load_data(32'h3000, words[0]);
      env.load_data(32'h3800, words[1]);
      env.model.start_pc = prog.base;
      env.model.pc       = prog.base;
    end
    env.compare_state();
  endtask

  // Debug halt, single steps and a breakpoint inside a loop
  task automatic debug_control();
    cas_prog prog = frame();
    logic [31:0] body;
    logic [31:0] value;
    logic [31:0] cycle_halted;
    bit left_halt;
    int committed;
    edge_values(prog);
    prog.li(1, 32'h2000);
    prog.add_ref(cas_enc::loopi(0, 0, 300, 0), "spin_end", FIX_END);
    prog.stop();
    body = prog.here();
    prog.add(cas_enc::m_imm("LW", 20, 1, 1));
    prog.add(cas_enc::v0("VMAC", 4, 1, 2));
    prog.add(cas_enc::i("ADDI", 21, 21, 1));
    prog.stop();
    prog.one(cas_enc::m_imm("SW", 21, 1, 0));
    prog.label("spin_end");
    finish(prog);
    edge_data();
    env.load_program(prog);
    env.begin_run(prog);

    // Halt request while the loop runs
    repeat (300) @(negedge env.ctl.clk);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd1);
    repeat (50) @(negedge env.ctl.clk);
    env.expect_equal("halted after DBG_CTRL.HALT", env.ctl.halted, 1'b1);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal("DBG_STATUS after HALT", value, 32'h3);
    env.compare_state(32'h0, 32'h0, 0);

    // STICKY written and CYCLE read through the debug port. The scoreboard
    // takes the new STICKY before the write, in case the trace shows it.
    env.model.sticky   = 5'h15;
    env.sb.sticky_seen = 5'h15;
    env.reg_write(3, int'(cas_pkg::CSR_STICKY), 0, 32'hFFFF_FFF5);
    env.reg_read(3, int'(cas_pkg::CSR_STICKY), 0, value);
    env.expect_equal("STICKY after a debug write", value, {27'd0, env.model.sticky});
    env.reg_read(3, int'(cas_pkg::CSR_CYCLE), 0, cycle_halted);
    repeat (40) @(negedge env.ctl.clk);
    env.reg_read(3, int'(cas_pkg::CSR_CYCLE), 0, value);
    env.expect_equal("CYCLE while halted", value, cycle_halted);

    // Each STEP runs exactly one bundle
    for (int step = 0; step < 6; step++) begin
      committed = env.sb.commits;
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd4);
      repeat (60) @(negedge env.ctl.clk);
      env.expect_equal($sformatf("bundles run by STEP %0d", step), env.sb.commits - committed, 1);
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
      env.expect_equal($sformatf("DBG_STATUS after STEP %0d", step), value, 32'h5);
    end
    env.compare_state(32'h0, 32'h0, 0);
    env.reg_read(3, int'(cas_pkg::CSR_CYCLE), 0, value);
    env.checks++;
    if (value - cycle_halted < 32'd6) begin
      env.error($sformatf("CYCLE advanced by %0d over six STEPs", value - cycle_halted));
    end

    // A breakpoint on the first body bundle stops once an iteration
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_ADDR) + 32'h8, body);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'd1);
    for (int hit = 0; hit < 4; hit++) begin
      committed = env.sb.commits;
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
      env.wait_stop(500, left_halt);
      repeat (8) @(negedge env.ctl.clk);
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
      env.expect_equal($sformatf("DBG_STATUS at breakpoint hit %0d", hit), value, 32'h7);
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
      env.expect_equal($sformatf("DBG_PC at breakpoint hit %0d", hit), value, body);
      env.expect_equal($sformatf("model at breakpoint hit %0d", hit), env.model.pc, body);
      if (hit > 0) begin
        env.expect_equal($sformatf("bundles between hits %0d", hit), env.sb.commits - committed, 2);
      end
    end

    // Off again, and on to the end
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'd0);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    env.wait_stop(100000, left_halt);
    repeat (8) @(negedge env.ctl.clk);
    env.sb.armed = 0;
    env.expect_equal("model at the end", env.model.pc, prog.addr_of("end"));
    env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // Debug edges: select then read, and leaving a breakpoint address
  // --------------------------------------------------------------------------
  // Host port handshakes, as cycle numbers of the rising edge that takes them
  longint host_b_cycle;
  longint host_ar_cycle;
  longint host_r_cycle;
  bit     host_r_waiting;

  task automatic watch_host();
    forever begin
      @(negedge env.ctl.clk);
      #(cas_host::SETTLE);
      if (env.host.vif.bvalid && env.host.vif.bready) host_b_cycle = env.ctl.cycle + 1;
      if (host_r_waiting && env.host.vif.rvalid) begin
        host_r_cycle   = env.ctl.cycle + 1;
        host_r_waiting = 0;
      end
      if (env.host.vif.arvalid && env.host.vif.arready) begin
        host_ar_cycle  = env.ctl.cycle + 1;
        host_r_waiting = 1;
      end
    end
  endtask

  function automatic logic [31:0] reg_select(int class_code, int index, int word);
    return {18'd0, 2'(word), 3'd0, 5'(index), 2'd0, 2'(class_code)};
  endfunction

  // One-beat read presented in the cycle after the caller's falling edge
  task automatic read_now(logic [31:0] addr, output logic [31:0] value, output logic [1:0] resp);
    logic [31:0] data [$];
    logic [ 1:0] resps[$];
    env.host.read_burst(addr, 1, data, resps, 3'd2, 2'd1, 1);
    value = data[0];
    resp  = resps[0];
  endtask

  // DBG_REG_SEL write, then the DBG_REG_DATA read on the first edge after the
  // write response. Returns the cycles from that response to the read
  // address handshake and from the handshake to read valid.
  task automatic select_then_read(int class_code, int index, int word, output logic [31:0] value,
                                  output int distance, output int latency);
    logic [31:0] data   [$];
    logic [ 3:0] strobes[$];
    logic [ 1:0] resp;
    data.push_back(reg_select(class_code, index, word));
    strobes.push_back(4'hF);
    env.host.write_burst(env.DBG + 32'(cas_pkg::DBG_REG_SEL), data, strobes, resp, 3'd2, 2'd1, 1);
    env.expect_equal("DBG_REG_SEL write response", resp, 2'b00);
    read_now(env.DBG + 32'(cas_pkg::DBG_REG_DATA), value, resp);
    env.expect_equal("DBG_REG_DATA read response", resp, 2'b00);
    distance = int'(host_ar_cycle - host_b_cycle);
    latency  = int'(host_r_cycle - host_ar_cycle);
  endtask

  // DBG_REG_SEL write with the DBG_REG_DATA read presented in the cycle after
  // the write data beat, before the write response. The two are in the block
  // together, so the read may return either selection.
  task automatic select_under_read(int class_code, int index, int word, output logic [31:0] value,
                                   output int distance);
    logic [31:0] data   [$];
    logic [ 3:0] strobes[$];
    logic [ 1:0] write_resp;
    logic [ 1:0] read_resp;
    longint      w_cycle;
    data.push_back(reg_select(class_code, index, word));
    strobes.push_back(4'hF);
    fork
      env.host.write_burst(env.DBG + 32'(cas_pkg::DBG_REG_SEL), data, strobes, write_resp, 3'd2,
                           2'd1, 1);
      begin
        forever begin
          #(cas_host::SETTLE);
          if (env.host.vif.wvalid && env.host.vif.wready) break;
          @(negedge env.ctl.clk);
        end
        w_cycle = env.ctl.cycle + 1;
        @(negedge env.ctl.clk);
        read_now(env.DBG + 32'(cas_pkg::DBG_REG_DATA), value, read_resp);
      end
    join
    env.expect_equal("DBG_REG_SEL write response under a read", write_resp, 2'b00);
    env.expect_equal("DBG_REG_DATA read response under a write", read_resp, 2'b00);
    distance = int'(host_ar_cycle - w_cycle);
  endtask

  // Register write through the debug port, taken by the model first. The
  // write shows in the trace like a bundle's, so the scoreboard expects it.
  // Vector words alternate between two registers, so a word merged into a
  // copy of the previously selected register shows.
  task automatic debug_write(int class_code, int index, int word, logic [31:0] value);
    reg_write_t expected;
    expected.addr      = index;
    expected.any_value = 0;
    case (class_code)
      0: begin
        env.model.r[index] = value;
        expected.data      = 128'(value);
        env.sb.s_queue[index].push_back(expected);
      end
      1: begin
        env.model.v[index][32*word+:32] = value;
        expected.data = env.model.v[index];
        env.sb.v_queue[index].push_back(expected);
      end
      default: begin
        env.model.p[index] = value[7:0];
        expected.data      = 128'(value[7:0]);
        env.sb.p_queue[index].push_back(expected);
      end
    endcase
    select_then_write(class_code, index, word, value);
  endtask

  // DBG_REG_SEL write, then the DBG_REG_DATA write on the first edge after
  // the write response
  task automatic select_then_write(int class_code, int index, int word, logic [31:0] value);
    logic [31:0] data   [$];
    logic [ 3:0] strobes[$];
    logic [ 1:0] resp;
    data.push_back(reg_select(class_code, index, word));
    strobes.push_back(4'hF);
    env.host.write_burst(env.DBG + 32'(cas_pkg::DBG_REG_SEL), data, strobes, resp, 3'd2, 2'd1, 1);
    env.expect_equal("DBG_REG_SEL write response", resp, 2'b00);
    data = '{value};
    env.host.write_burst(env.DBG + 32'(cas_pkg::DBG_REG_DATA), data, strobes, resp, 3'd2, 2'd1, 1);
    env.expect_equal("DBG_REG_DATA write response", resp, 2'b00);
  endtask

  function automatic logic [31:0] model_reg(int class_code, int index, int word);
    case (class_code)
      0: return env.model.r[index];
      1: return env.model.v[index][32*word+:32];
      default: return {24'd0, env.model.pred_value(index)};
    endcase
  endfunction

  // Resumes and halts again until a HALT lands with DBG_PC on the target
  task automatic halt_on(logic [31:0] target, string what);
    logic [31:0] value;
    bit landed = 0;
    int tries = 0;
    for (int attempt = 0; attempt < 80 && !landed; attempt++) begin
      tries++;
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
      repeat (gen.range(0, 9)) @(negedge env.ctl.clk);
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd1);
      repeat (30) @(negedge env.ctl.clk);
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
      env.expect_equal($sformatf("%s: DBG_STATUS after HALT %0d", what, attempt), value, 32'h3);
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
      env.expect_equal($sformatf("%s: DBG_PC after HALT %0d", what, attempt), value, env.model.pc);
      landed = (value == target);
    end
    env.checks++;
    if (!landed) env.error($sformatf("%s: no HALT landed on %08h in 80 tries", what, target));
    $display("debug_edges: %s, HALT landed on %08h after %0d tries", what, target, tries);
    if (!env.model.loop_active[0]) env.error($sformatf("%s: the spin loop ran out", what));
  endtask

  // One request from a halt at the target, with the breakpoint on it. STEP
  // must stop at the next bundle, RESUME at the target one trip later.
  task automatic leave_target(logic [31:0] target, bit resume, string what);
    logic [31:0] value;
    logic [31:0] count_before;
    logic [31:0] total_before;
    int          committed;
    bit          left_halt;
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_ADDR) + 32'h8, target);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'd1);
    env.reg_read(0, 21, 0, count_before);
    env.reg_read(0, 22, 0, total_before);
    env.expect_equal($sformatf("%s: r21 before", what), count_before, env.model.r[21]);
    committed = env.sb.commits;
    if (resume) begin
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
      env.wait_stop(500, left_halt);
      repeat (8) @(negedge env.ctl.clk);
    end else begin
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd4);
      repeat (60) @(negedge env.ctl.clk);
    end
    env.expect_equal($sformatf("%s: halted", what), env.ctl.halted, 1'b1);
    env.expect_equal($sformatf("%s: bundles run", what), env.sb.commits - committed,
                     resume ? 3 : 1);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal($sformatf("%s: DBG_STATUS", what), value, resume ? 32'h7 : 32'h5);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
    env.expect_equal($sformatf("%s: DBG_PC", what), value, resume ? target : target + 32'd4);
    env.expect_equal($sformatf("%s: model", what), env.model.pc, resume ? target : target + 32'd4);
    env.reg_read(0, 21, 0, value);
    env.expect_equal($sformatf("%s: r21 after the target bundle", what), value,
                     count_before + 32'd3);
    env.reg_read(0, 22, 0, value);
    env.expect_equal($sformatf("%s: r22", what), value, total_before + (resume ? 32'd1 : 32'd0));
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'd0);
  endtask

  task automatic debug_edges();
    cas_prog     prog = frame();
    logic [31:0] target;
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] other;
    int          class_code [$];
    int          index      [$];
    int          word       [$];
    int          distance;
    int          latency;
    int          status_latency;
    int          fewest = 1000;
    int          most = 0;
    int          new_seen = 0;
    edge_values(prog);
    prog.li(20, 32'h0000_00A5);
    prog.one(cas_enc::pmov(3, 20));
    prog.li(21, 32'h0);
    prog.li(22, 32'h0);
    prog.li(23, 32'h0);
    prog.add_ref(cas_enc::loopi(0, 0, 1000, 0), "spin_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::i("ADDI", 22, 22, 1));
    target = prog.here();
    prog.one(cas_enc::i("ADDI", 21, 21, 3));
    prog.one(cas_enc::i("ADDI", 23, 23, 5));
    prog.label("spin_end");
    finish(prog);
    edge_data();
    env.load_program(prog);
    fork
      watch_host();
    join_none
    env.begin_run(prog);
    repeat (200) @(negedge env.ctl.clk);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd1);
    repeat (30) @(negedge env.ctl.clk);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal("DBG_STATUS after HALT", value, 32'h3);

    // Known values written through the debug port
    for (int reg_index = 2; reg_index <= 5; reg_index++) begin
      debug_write(0, reg_index, 0, env.host.next());
    end
    for (int part = 0; part < 4; part++) begin
      for (int reg_index = 7; reg_index <= 8; reg_index++) begin
        debug_write(1, reg_index, part, env.host.next());
      end
    end
    for (int reg_index = 5; reg_index <= 6; reg_index++) begin
      debug_write(2, reg_index, 0, env.host.next());
    end

    // Reads of registers written by the program and by the port
    class_code = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2};
    index      = '{2, 3, 4, 5, 10, 12, 14, 7, 7, 8, 8, 1, 3, 6, 5, 6, 3, 0, 1};
    word       = '{0, 0, 0, 0, 0, 0, 0, 0, 3, 1, 2, 0, 2, 3, 0, 0, 0, 0, 0};
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    status_latency = int'(host_r_cycle - host_ar_cycle);
    for (int round = 0; round < 2; round++) begin
      foreach (class_code[item]) begin
        int pick = (round == 0) ? item : class_code.size() - 1 - item;
        select_then_read(class_code[pick], index[pick], word[pick], value, distance, latency);
        env.expect_equal($sformatf("select then read, class %0d index %0d word %0d",
                                   class_code[pick], index[pick], word[pick]), value,
                         model_reg(class_code[pick], index[pick], word[pick]));
        env.expect_equal($sformatf("DBG_REG_DATA read latency, class %0d index %0d",
                                   class_code[pick], index[pick]), latency, status_latency + 1);
        if (distance < fewest) fewest = distance;
        if (distance > most) most = distance;
      end
    end
    $display("debug_edges: read address %0d to %0d cycles after the select write response",
             fewest, most);
    $display("debug_edges: DBG_STATUS read valid %0d cycles after its address", status_latency);

    // The read under the select write sees the old or the new selection
    fewest = 1000;
    most   = 0;
    foreach (class_code[item]) begin
      int previous = (item == 0) ? class_code.size() - 1 : item - 1;
      other    = model_reg(class_code[previous], index[previous], word[previous]);
      expected = model_reg(class_code[item], index[item], word[item]);
      select_under_read(class_code[item], index[item], word[item], value, distance);
      env.checks++;
      if (value !== expected && value !== other) begin
        env.error($sformatf("read under select %0d/%0d/%0d: %08h, expected %08h or %08h",
                            class_code[item], index[item], word[item], value, expected, other));
      end
      if (value === expected && expected !== other) new_seen++;
      if (distance < fewest) fewest = distance;
      if (distance > most) most = distance;
    end
    $display("debug_edges: read address %0d to %0d cycles after the select data beat", fewest,
             most);
    $display("debug_edges: new selection seen in %0d of %0d reads", new_seen, class_code.size());
    env.compare_state(32'h0, 32'h0, 0);

    // STEP and RESUME from a HALT that lands on the breakpoint address
    halt_on(target, "HALT then STEP");
    leave_target(target, 0, "HALT then STEP");
    halt_on(target, "HALT then RESUME");
    leave_target(target, 1, "HALT then RESUME");

    // The same from DBG_PC written while halted away from the target
    halt_on(target + 32'd4, "DBG_PC then STEP");
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_PC), target);
    env.model.pc = target;
    leave_target(target, 0, "DBG_PC then STEP");
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_PC), target);
    env.model.pc = target;
    leave_target(target, 1, "DBG_PC then RESUME");

    // On to the end
    begin
      bit left_halt;
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
      env.wait_stop(100000, left_halt);
      repeat (8) @(negedge env.ctl.clk);
      env.sb.armed = 0;
      env.expect_equal("model at the end", env.model.pc, prog.addr_of("end"));
      env.compare_state();
    end
  endtask

  // --------------------------------------------------------------------------
  // Host port bursts and responses
  // --------------------------------------------------------------------------
  // Beat addresses and byte lanes follow the AXI4 rules, computed here apart
  // from the design.
  function automatic logic [31:0] beat_addr(logic [31:0] start, int size, int beats, int burst,
                                            int beat);
    int bytes = 1 << size;
    logic [31:0] aligned = start & ~32'(bytes - 1);
    if (burst == 0) return start;
    if (burst == 1) return (beat == 0) ? start : aligned + 32'(beat * bytes);
    begin
      int span = bytes * beats;
      logic [31:0] boundary = (start / span) * span;
      return boundary + ((start - boundary + 32'(beat * bytes)) % span);
    end
  endfunction

  function automatic logic [3:0] beat_lanes(logic [31:0] addr, int size);
    int bytes = 1 << size;
    logic [3:0] lanes = '0;
    int first = int'(addr[1:0]);
    int last = int'((addr & ~32'(bytes - 1)) % 4) + bytes - 1;
    for (int lane = first; lane <= last && lane < 4; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  // Expected bytes of the window, kept apart from the reference model
  logic [7:0] expected_bytes[logic [31:0]];

  function automatic logic [7:0] expected_byte(logic [31:0] addr);
    if (expected_bytes.exists(addr)) return expected_bytes[addr];
    if (addr < env.model.dtcm_size) return env.model.dtcm[addr];
    return env.model.itcm[(addr-cas_pkg::ITCM_BASE)>>2][8*addr[1:0]+:8];
  endfunction

  task automatic host_bursts();
    logic [31:0] chunks[$];
    logic [31:0] value;
    logic [1:0] resp;
    logic [31:0] data[$];
    logic [1:0] resps[$];
    logic [3:0] strobes[$];
    env.load_random_data(gen);
    begin
      logic [31:0] words[$];
      for (int index = 0; index < 2048; index++) words.push_back(env.host.next());
      env.host.write_words(cas_pkg::ITCM_BASE + 32'hC000, words);
      foreach (words[index]) env.model.itcm[(32'hC000>>2)+index] = words[index];
    end

    // Writes of every type, size and a spread of lengths, one chunk each
    for (int index = 0; index < 24; index++) begin
      burst_write(index, chunks);
    end

    // Refused bursts write nothing
    for (int index = 0; index < 4; index++) begin
      logic [31:0] chunk = 32'h7800 + 32'(256 * index);
      int beats = (index == 0) ? 17 : (index == 1) ? 3 : 2;
      int burst = (index == 0) ? 0 : (index == 1) ? 2 : 1;
      int size = (index == 2) ? 3 : 2;
      data.delete();
      strobes.delete();
      for (int beat = 0; beat < beats; beat++) begin
        data.push_back(env.host.next());
        strobes.push_back(index == 3 ? 4'h0 : 4'hF);
      end
      env.host.write_burst(chunk, data, strobes, resp, 3'(size), 2'(burst));
      env.expect_equal($sformatf("response of refused burst %0d", index), resp,
                       (index == 3) ? 2'b00 : 2'b10);
      chunks.push_back(chunk);
    end

    // Each chunk is read once, in full words
    foreach (chunks[index]) begin
      logic [31:0] words[$];
      env.host.read_words(chunks[index], 64, words);
      foreach (words[word]) begin
        logic [31:0] addr = chunks[index] + 32'(4 * word);
        logic [31:0] expected;
        for (int lane = 0; lane < 4; lane++) expected[8*lane+:8] = expected_byte(addr + 32'(lane));
        env.expect_equal($sformatf("word %08h after bursts", addr), words[word], expected);
      end
    end

    // Narrow and wrapping reads of the ITCM
    for (int index = 0; index < 12; index++) begin
      int size = index % 3;
      int burst = 1 + index % 2;
      int beats = (burst == 2) ? (2 << (index % 4)) : 1 + int'(env.host.next() % 16);
      logic [31:0] start = cas_pkg::ITCM_BASE + 32'hC000 + 32'(64 * index) + 32'(env.host.next() % 32);
      start &= ~32'((1 << size) - 1);
      env.host.read_burst(start, beats, data, resps, 3'(size), 2'(burst));
      foreach (data[beat]) begin
        logic [31:0] addr = beat_addr(start, size, beats, burst, beat);
        logic [ 3:0] lanes = beat_lanes(addr, size);
        for (int lane = 0; lane < 4; lane++) begin
          if (lanes[lane]) begin
            env.expect_equal($sformatf("ITCM byte %08h of read %0d", {addr[31:2], 2'(lane)}, index),
                             data[beat][8*lane+:8], expected_byte({addr[31:2], 2'(lane)}));
          end
        end
        env.expect_equal($sformatf("response of ITCM read %0d", index), resps[beat], 2'b00);
      end
    end

    // Responses from the address map and the registers
    env.host.read32(32'h0003_0000, value, resp);
    env.expect_equal("read of an unmapped window address", resp, 2'b11);
    env.host.write32(32'h0003_0000, 32'h1, resp);
    env.expect_equal("write to an unmapped window address", resp, 2'b11);
    env.host.read32(cas_pkg::CTRL_BASE + 32'h2000, value, resp);
    env.expect_equal("read of an unmapped control page", resp, 2'b11);
    env.host.write32(env.SYS + 32'(cas_pkg::SYS_ID), 32'h1, resp);
    env.expect_equal("write to SYS_ID", resp, 2'b10);
    env.host.read32(env.TRAP + 32'h0FF0, value, resp);
    env.expect_equal("read of an unmapped offset", resp, 2'b10);
    env.host.poke(env.TRAP + 32'(cas_pkg::TRAP_SCRATCH), 32'h1234_5678);
    data = '{32'hFFFF_FFFF};
    strobes = '{4'h3};
    env.host.write_burst(env.TRAP + 32'(cas_pkg::TRAP_SCRATCH), data, strobes, resp);
    env.expect_equal("partial write to TRAP_SCRATCH", resp, 2'b10);
    env.host.peek(env.TRAP + 32'(cas_pkg::TRAP_SCRATCH), value);
    env.expect_equal("TRAP_SCRATCH after a refused write", value, 32'h1234_5678);
    env.host.poke(env.TRAP + 32'(cas_pkg::TRAP_SCRATCH), 32'h0);
    smoke();
  endtask

  // One write burst of a random legal shape into a fresh 256-byte chunk
  task automatic burst_write(int index, ref logic [31:0] chunks[$]);
    int size = index % 3;
    int burst = (index / 3) % 3;
    int beats;
    logic [31:0] chunk = ((index % 2) ? cas_pkg::ITCM_BASE + 32'hC000 : 32'h6000) +
        32'(256 * index);
    logic [31:0] start;
    logic [31:0] data[$];
    logic [3:0] strobes[$];
    logic [1:0] resp;
    case (burst)
      0: beats = 1 + int'(env.host.next() % 16);
      1: beats = 1 + int'(env.host.next() % 32);
      default: beats = 2 << (index % 4);
    endcase
    start = chunk + 32'(env.host.next() % 64);
    if (burst == 2) start &= ~32'((1 << size) - 1);
    for (int beat = 0; beat < beats; beat++) begin
      logic [31:0] addr = beat_addr(start, size, beats, burst, beat);
      logic [ 3:0] lanes = beat_lanes(addr, size);
      logic [ 3:0] strobe = lanes & 4'(env.host.next());
      logic [31:0] word = env.host.next();
      data.push_back(word);
      strobes.push_back(strobe);
      for (int lane = 0; lane < 4; lane++) begin
        if (strobe[lane]) expected_bytes[{addr[31:2], 2'(lane)}] = word[8*lane+:8];
      end
    end
    env.host.write_burst(start, data, strobes, resp, 3'(size), 2'(burst));
    env.expect_equal($sformatf("response of write burst %0d", index), resp, 2'b00);
    chunks.push_back(chunk);
  endtask

  // Host reads leave both TCMs unchanged
  task automatic host_reread();
    logic [31:0] words [$];
    logic [31:0] first [$];
    logic [31:0] second[$];
    logic [31:0] bases [2] = '{32'h0000_1000, cas_pkg::ITCM_BASE + 32'h8000};
    for (int index = 0; index < 64; index++) words.push_back(env.host.next());
    foreach (bases[region]) begin
      env.host.write_words(bases[region], words);
      env.host.read_words(bases[region], words.size(), first);
      env.host.read_words(bases[region], words.size(), second);
      foreach (words[index]) begin
        env.expect_equal($sformatf("first read of %08h", bases[region] + 32'(4 * index)),
                         first[index], words[index]);
        env.expect_equal($sformatf("second read of %08h", bases[region] + 32'(4 * index)),
                         second[index], words[index]);
      end
    end
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // Random programs
  // --------------------------------------------------------------------------
  // The memory that the program leaves unused holds random words, and the
  // whole DTCM is compared.
  task automatic random_program(int bundles);
    cas_prog prog = gen.program_random(bundles);
    cas_fill fill = new(env, seed);
    bit reached;
    env.load_random_data(gen);
    fill.dtcm(32'(4 * cas_gen::DATA_WORDS));
    env.load_program(prog);
    fill.itcm(prog);
    fill.report("random");
    env.run(prog, 50 * bundles + 100000, reached);
    if (reached) env.compare_state(32'h0, env.model.dtcm_size);
    $display("random: %0d bundles committed, %0d traps", env.sb.commits, env.sb.traps);
  endtask

  task automatic smoke();
    cas_prog prog = new();
    prog.li(1, 32'h2000);
    prog.one(cas_enc::i("ADDI", 10, 0, 5));
    prog.add(cas_enc::i("ADDI", 11, 10, 7));
    prog.add(cas_enc::m_imm("LW", 12, 1, 1));
    prog.stop();
    prog.one(cas_enc::m_imm("SW", 11, 1, 1));
    finish(prog);
    env.load_random_data(gen);
    env.run_and_compare(prog);
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "smoke": smoke();
      "scalar_alu": scalar_alu();
      "scalar_branch": scalar_branch();
      "csr_pred": csr_pred();
      "ls_modes": ls_modes();
      "vector_ops": vector_ops();
      "turbo": turbo();
      "hazards": hazards();
      "illegal": illegal();
      "traps": traps();
      "mpu": mpu();
      "loops": loops();
      "loops_host": loops_host();
      "loop_overhead": loop_overhead();
      "loop_same_start": loop_same_start();
      "reset_core_stores": reset_core_stores();
      "reset_first_access": reset_first_access();
      "reset_block_traffic": reset_block_traffic();
      "reset_core_traffic": reset_core_traffic();
      "host_reread": host_reread();
      "debug_control": debug_control();
      "debug_edges": debug_edges();
      "host_bursts": host_bursts();
      "host_traffic": host_traffic();
      "random": random_program(400);
      "random_long": random_program(3000);
      default: known = 0;
    endcase
  endtask
endclass

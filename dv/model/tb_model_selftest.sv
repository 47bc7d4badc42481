// ============================================================================
// tb_model_selftest.sv : known-answer checks of the ISA reference model
// ============================================================================
module tb_model_selftest;
  import cas_isa_pkg::*;

  localparam int STEP_LIMIT = 10000;
  localparam int RANDOM_PROGRAMS = 40;

  int errors = 0;
  int checks = 0;
  cas_isa_model model;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic void expect_value(string what, logic [127:0] seen, logic [127:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $display("[ERROR] %s: expected %0h, seen %0h", what, expected, seen);
    end
  endfunction

  function automatic logic [127:0] lanes(int l0, int l1, int l2, int l3, int l4, int l5, int l6,
                                         int l7);
    return {16'(l7), 16'(l6), 16'(l5), 16'(l4), 16'(l3), 16'(l2), 16'(l1), 16'(l0)};
  endfunction

  // One bundle in a new model, loaded or stepped once
  function automatic void load_bundle(logic [31:0] words[$], bit build_m = 1);
    cas_prog prog = new();
    foreach (words[index]) prog.add(words[index]);
    prog.stop();
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(build_m);
    model.load_program(prog);
  endfunction

  function automatic cas_commit step_bundle(logic [31:0] words[$], bit build_m = 1, bit ie = 0);
    load_bundle(words, build_m);
    if (ie) model.ie = 1;
    return model.step();
  endfunction

  // Run from the program base up to the label "end"
  function automatic cas_commit run(cas_prog prog, bit build_m = 1);
    cas_commit rec;
    logic [31:0] stop_pc;
    prog.finish();
    model = new(build_m);
    model.load_program(prog);
    stop_pc = prog.addr_of("end");
    for (int count = 0; count < STEP_LIMIT; count++) begin
      if (model.pc == stop_pc || model.stopped) return rec;
      rec = model.step();
    end
    errors++;
    $display("[ERROR] program did not reach its end label");
    return rec;
  endfunction

  // --------------------------------------------------------------------------
  // Trellis against the tabulated code
  // --------------------------------------------------------------------------
  task automatic check_trellis();
    int next_table[8][2] = '{
        '{0, 4},
        '{4, 0},
        '{5, 1},
        '{1, 5},
        '{2, 6},
        '{6, 2},
        '{7, 3},
        '{3, 7}
    };
    int parity_table[8][2] = '{
        '{0, 1},
        '{0, 1},
        '{1, 0},
        '{1, 0},
        '{1, 0},
        '{1, 0},
        '{0, 1},
        '{0, 1}
    };
    model = new(1);
    for (int state = 0; state < 8; state++) begin
      for (int u = 0; u < 2; u++) begin
        expect_value($sformatf("trellis next S%0d u%0d", state, u), model.trellis_next[state][u],
                     next_table[state][u]);
        expect_value($sformatf("trellis parity S%0d u%0d", state, u), model.trellis_par[state][u],
                     parity_table[state][u]);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Scalar slot
  // --------------------------------------------------------------------------
  task automatic check_scalar();
    cas_prog   prog = new();
    cas_commit rec;
    prog.li(1, 32'h7FFF_FFFF);
    prog.li(2, 32'd1);
    prog.li(3, 32'd100);
    prog.li(4, {16'd105, 16'd10});
    prog.li(5, 32'hFFFF_FFFE);
    prog.li(6, 32'd3);
    prog.li(7, 32'h7FF0_0010);
    prog.li(8, 32'h0020_8005);
    prog.add(cas_enc::r("ADDS", 10, 1, 2));
    prog.stop();
    prog.one(cas_enc::r("ADDM", 11, 3, 4));
    prog.one(cas_enc::r("MULH", 12, 5, 6));
    prog.one(cas_enc::r("MULHU", 13, 5, 5));
    prog.one(cas_enc::r("ADDH2S", 14, 7, 8));
    prog.one(cas_enc::r("ADDPK", 15, 8, 7));
    prog.one(cas_enc::i("SRAI", 16, 5, 1));
    prog.one(cas_enc::r("SLT", 17, 5, 6));
    prog.one(cas_enc::r("SLTU", 18, 5, 6));
    prog.one(cas_enc::csrr(19, 0));
    // Read before write inside one bundle: r3 and r6 swap
    prog.add(cas_enc::r("ADD", 6, 3, 0));
    prog.add(cas_enc::v0("VRADD", 3, 0, 0));
    prog.stop();
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    rec = run(prog);
    expect_value("ADDS clamps", model.r[10], 32'h7FFF_FFFF);
    expect_value("ADDM wraps at the modulus", model.r[11], 32'd5);
    expect_value("MULH", model.r[12], 32'hFFFF_FFFF);
    expect_value("MULHU", model.r[13], 32'hFFFF_FFFC);
    expect_value("ADDH2S", model.r[14], 32'h7FFF_8015);
    expect_value("ADDPK", model.r[15], 32'h0020_8015);
    expect_value("SRAI", model.r[16], 32'hFFFF_FFFF);
    expect_value("SLT", model.r[17], 32'd1);
    expect_value("SLTU", model.r[18], 32'd0);
    expect_value("STICKY.SCALAR", model.r[19], 32'd1);
    expect_value("read before write", model.r[6], 32'd100);
    expect_value("VRADD of zero lanes", model.r[3], 32'd0);
  endtask

  // --------------------------------------------------------------------------
  // Addressing modes
  // --------------------------------------------------------------------------
  task automatic check_addressing();
    cas_prog   prog = new();
    cas_commit rec;
    prog.li(2, 32'h0000_0100);
    prog.li(3, {16'h0020, 16'h0100});
    prog.li(4, 32'h0000_0000);
    prog.li(5, 32'h0000_0008);
    prog.li(6, 32'h0000_0200);
    // CIRC with an immediate step of 16 bytes on a 32-byte buffer
    prog.one(cas_enc::m_circ_imm("LW", 10, 2, 4));
    prog.one(cas_enc::m_circ_imm("LW", 11, 2, 4));
    prog.one(cas_enc::m_circ_imm("LW", 12, 2, 4));
    // BREV through 16 entries of 8 bytes
    prog.one(cas_enc::m_brev("LW", 13, 4, 5));
    prog.one(cas_enc::m_brev("LW", 14, 4, 5));
    prog.one(cas_enc::m_brev("LW", 15, 4, 5));
    // Overlapping stores in one bundle: LS1 bytes win
    prog.li(16, 32'h1111_1111);
    prog.li(17, 32'h2222_2222);
    prog.add(cas_enc::m_imm("SW", 16, 6, 0));
    prog.add(cas_enc::m_imm("SH", 17, 7, 0));
    prog.stop();
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(1);
    for (int addr = 0; addr < 32'h400; addr += 4) model.set_dtcm_word(addr, addr);
    model.load_program(prog);
    model.r[7] = 32'h0000_0202;
    for (int count = 0; count < 100 && model.pc != prog.addr_of("end"); count++) begin
      rec = model.step();
      if (rec.trap) begin
        errors++;
        $display("[ERROR] unexpected trap: %s", rec.describe());
        break;
      end
    end
    expect_value("CIRC first", model.r[10], 32'h100);
    expect_value("CIRC second", model.r[11], 32'h110);
    expect_value("CIRC wraps", model.r[12], 32'h100);
    expect_value("CIRC pointer", model.r[2], 32'h110);
    expect_value("BREV first", model.r[13], 32'h0);
    expect_value("BREV second", model.r[14], 32'h8);
    expect_value("BREV third", model.r[15], 32'h4);
    expect_value("BREV pointer", model.r[4], 32'hC);
    expect_value("LS1 bytes win", model.get_dtcm_word(32'h200), 32'h2222_1111);
    expect_value("post-increment of zero", model.r[6], 32'h200);
  endtask

  // --------------------------------------------------------------------------
  // Vector MAC and rounding
  // --------------------------------------------------------------------------
  task automatic check_mac();
    model = new(1);
    begin
      cas_prog   prog = new();
      cas_commit rec;
      prog.one(cas_enc::v0("VCMUL", 4, 1, 2));
      prog.add(cas_enc::v0("VRND", 6, 8, 0, 15));
      prog.add(cas_enc::v1("VMOV", 10, 1, 0));
      prog.stop();
      prog.one(cas_enc::v0("VMULR", 7, 3, 3, 15));
      prog.label("end");
      prog.one(cas_enc::j("J", 0));
      prog.finish();
      model.load_program(prog);
      model.v[1] = lanes(3, 4, -32768, -32768, 0, 0, 1, 1);
      model.v[2] = lanes(5, -2, -32768, -32768, 0, 0, 1, 1);
      model.v[3] = lanes(-32768, 0, 0, 0, 0, 0, 0, 0);
      model.v[8] = {32'h0001_4000, 32'h0000_3FFF, 32'hFFFF_C000, 32'h0000_4000};
      model.v[9] = {32'd0, 32'd0, 32'h8000_0000, 32'h7FFF_FFFF};
      while (model.pc != prog.addr_of("end")) rec = model.step();
      expect_value("VCMUL real", model.v[4][31:0], 32'd23);
      expect_value("VCMUL imaginary", model.v[4][63:32], 32'd14);
      expect_value("VCMUL real saturates at zero", model.v[4][95:64], 32'd0);
      expect_value("VCMUL imaginary saturates", model.v[4][127:96], 32'h7FFF_FFFF);
      expect_value("VRND lanes 0 to 3", model.v[6][63:0], {16'd3, 16'd0, 16'd0, 16'd1});
      expect_value("VRND lanes 4 to 7", model.v[6][127:64], {16'd0, 16'd0, 16'h8000, 16'h7FFF});
      expect_value("VMULR of the most negative square", model.v[7][15:0], 16'h7FFF);
      expect_value("STICKY.MAC", model.sticky, 5'b00010);
    end
  endtask

  // --------------------------------------------------------------------------
  // Pack and unpack
  // --------------------------------------------------------------------------
  task automatic check_pack();
    cas_prog   prog = new();
    cas_commit rec;
    prog.one(cas_enc::v1("VPACK8", 3, 1, 2, 2));
    prog.one(cas_enc::v1("VPACK4", 4, 1, 2, 0));
    prog.one(cas_enc::v1("VUNPK4", 5, 6, 1, 3));
    prog.one(cas_enc::v1("VUNPK4", 7, 6, 1, 13));
    prog.one(cas_enc::v1("VPACK6", 8, 1, 2, 0, 1));
    prog.one(cas_enc::m_imm("VST", 8, 9, 0, 2));
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(1);
    model.load_program(prog);
    for (int addr = 0; addr < 32'h100; addr += 4) model.set_dtcm_word(addr, 32'hA5A5_A5A5);
    model.v[1] = lanes(6, -6, 5, -5, 2, -2, 1000, -8);
    model.v[2] = lanes(1, 0, 0, 0, 0, 0, 0, 7);
    model.v[6] = {64'd0, 32'h7000_000F, 32'd0};
    model.p[1] = 8'h3F;
    model.p[2] = 8'h3F;
    while (model.pc != prog.addr_of("end")) rec = model.step();
    // Shift 2, ties away from zero, symmetric clamp at 127
    expect_value("VPACK8 values 0 to 7", model.v[3][63:0], 64'hFE7F_FF01_FF01_FE02);
    expect_value("VPACK8 values 8 to 15", model.v[3][127:64], 64'h0200_0000_0000_0000);
    expect_value("VPACK4 values 0 to 7", model.v[4][31:0], 32'h97E2_B5A6);
    expect_value("VPACK4 upper bits", model.v[4][127:64], 64'd0);
    expect_value("VUNPK4 group 1 shift 3", model.v[5], lanes(-8, 0, 0, 0, 0, 0, 0, 56));
    expect_value("VUNPK4 saturating", model.v[7][127:112], 16'h7FFF);
    expect_value("STICKY.PACK", model.sticky[cas_pkg::STK_PACK], 1'b1);
    expect_value("VST of six lanes, word 0", model.get_dtcm_word(32'h0), 32'h82EC_5E86);
    expect_value("VST of six lanes, word 1", model.get_dtcm_word(32'h4), 32'h0001_000F);
    expect_value("VST of six lanes, word 2", model.get_dtcm_word(32'h8), 32'h0000_0000);
    expect_value("VST keeps bytes 12 to 15", model.get_dtcm_word(32'hC), 32'hA5A5_A5A5);
  endtask

  // --------------------------------------------------------------------------
  // Turbo butterfly
  // --------------------------------------------------------------------------
  task automatic check_turbo();
    cas_prog   prog = new();
    cas_commit rec;
    prog.one(cas_enc::v1("VACSF", 3, 1, 10));
    prog.one(cas_enc::v1("VACSB", 4, 2, 11));
    prog.one(cas_enc::v0("VEXT", 5, 1, 2, 2, 6));
    prog.one(cas_enc::v1("VACSF", 6, 7, 11));
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    model = new(1);
    prog.finish();
    model.load_program(prog);
    model.v[1]  = '0;
    model.v[2]  = lanes(0, 10, 20, 30, 40, 50, 60, 70);
    model.v[7]  = lanes(-32768, -32768, 32767, 32767, 32767, 32767, 32767, 32767);
    model.r[10] = {16'd4, 16'd10};
    model.r[11] = '0;
    model.r[18] = {16'd100, 16'd0};
    while (model.pc != prog.addr_of("end")) rec = model.step();
    expect_value("VACSF", model.v[3], lanes(0, -4, -4, 0, 0, -4, -4, 0));
    expect_value("VACSB", model.v[4], lanes(0, 0, 10, 10, 20, 20, 30, 30));
    expect_value("VEXT lane 6", model.v[5], lanes(0, 0, 0, 0, 0, 0, 10, 0));
    expect_value("VACSF pinned", model.v[6], lanes(0, 32767, 32767, 32767, 0, 32767, 32767, 32767));
    expect_value("STICKY.TURBO", model.sticky[cas_pkg::STK_TURBO], 1'b1);

    // Build N refuses the turbo opcodes
    rec = step_bundle('{cas_enc::v1("VACSF", 3, 1, 10)}, 0);
    expect_value("VACSF illegal in build N", {rec.trap, 5'(rec.cause)}, {1'b1, 5'd1});
  endtask

  // --------------------------------------------------------------------------
  // Viterbi add-compare-select
  // --------------------------------------------------------------------------
  // Code bits by the state masks of the ISA, independent of the model's
  // generator form
  function automatic int mask_code_bit(int state, int u, int n);
    int masks[3] = '{'h36, 'h27, 'h2B};
    return u ^ $countones(state & masks[n]) % 2;
  endfunction

  function automatic int mask_branch_metric(int state, int u, logic [31:0] soft_word);
    int metric = 0;
    for (int n = 0; n < 3; n++) begin
      int soft_bit = int'($signed(soft_word[8*n+:8]));
      metric += mask_code_bit(state, u, n) ? soft_bit : -soft_bit;
    end
    return metric;
  endfunction

  task automatic check_viterbi();
    cas_prog   prog;
    cas_commit rec;
    int        soft_step = 32'h0007_EC32;

    // Masks and the branch metric of state 10
    expect_value("mask of G0", cas_isa_model::viterbi_state_mask(0), 'h36);
    expect_value("mask of G1", cas_isa_model::viterbi_state_mask(1), 'h27);
    expect_value("mask of G2", cas_isa_model::viterbi_state_mask(2), 'h2B);
    expect_value("code bits of (10, 0)", {
                 1'(cas_isa_model::viterbi_code_bit(10, 0, 0)),
                 1'(cas_isa_model::viterbi_code_bit(10, 0, 1)),
                 1'(cas_isa_model::viterbi_code_bit(10, 0, 2))}, 3'b110);
    expect_value("bm(10, 0)", 32'(cas_isa_model::viterbi_branch_metric(10, 0, soft_step)), 32'd23);

    // Worked step in banks v2 to v9 and v10 to v17, other lanes zero, then
    // with metrics next to the wrap. Hand values for the zero lanes:
    // bm(8..15, 0) = -23, -77, 23, 77, 37, 63, -37, -63.
    prog = new();
    prog.one(cas_enc::vvacs(12, 3, 5, 20, 1));
    prog.one(cas_enc::vvacs(14, 3, 5, 31, 1));
    prog.one(cas_enc::vvacs(10, 2, 6, 16, 0));
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(0);
    model.load_program(prog);
    model.v[3]  = lanes(0, 0, 1000, 0, 0, 0, 0, 0);
    model.v[7]  = lanes(0, 0, 990, 0, 0, 0, 0, 0);
    model.r[5]  = soft_step;
    model.r[6]  = 32'hFF80_7F80;
    model.p[1]  = 8'h00;
    model.r[31] = 32'hFFFF_FFFF;
    rec = model.step();
    expect_value("VVACS group 1, vd", model.v[12], lanes(23, 23, 77, 77, 1023, 1013, 77, 77));
    expect_value("VVACS group 1, vd + 1", model.v[13], lanes(37, 37, 63, 63, 37, 37, 63, 63));
    expect_value("VVACS group 1, decisions", model.r[20], 32'h0000_5AA5);
    expect_value("VVACS writes three registers", {rec.vw.size(), rec.sw.size()}, {32'd2, 32'd1});
    model.v[3] = lanes(0, 0, 32760, 0, 0, 0, 0, 0);
    model.v[7] = lanes(0, 0, 32740, 0, 0, 0, 0, 0);
    rec = model.step();
    expect_value("VVACS next to the wrap, vd", model.v[14],
                 lanes(23, 23, 77, 77, -32753, 32763, 77, 77));
    expect_value("VVACS next to the wrap, decisions zero-extended", model.r[31], 32'h0000_5AA5);

    // Group 0 from soft bits -128, 127 and -128, metrics at both ends
    model.v[2] = lanes(-32768, 32767, -1, 1, 0, 0, 0, 0);
    model.v[6] = lanes(32767, -32768, 0, 0, 0, 0, 0, 0);
    rec = model.step();
    for (int t = 0; t < 16; t++) begin
      int i = t >> 1;
      int u = t & 1;
      logic [15:0] lower = 16'(lanes(-32768, 32767, -1, 1, 0, 0, 0, 0) >> (16 * i)) +
          16'(mask_branch_metric(i, u, 32'hFF80_7F80));
      logic [15:0] upper = 16'(lanes(32767, -32768, 0, 0, 0, 0, 0, 0) >> (16 * i)) +
          16'(mask_branch_metric(i + 32, u, 32'hFF80_7F80));
      bit take_upper = $signed(16'(upper - lower)) > 0;
      logic [127:0] bank = (t < 8) ? model.v[10] : model.v[11];
      expect_value($sformatf("VVACS group 0, state %0d", t), bank[16*(t%8)+:16],
                   take_upper ? upper : lower);
      expect_value($sformatf("VVACS group 0, decision %0d", t), model.r[16][t], take_upper);
    end
    expect_value("VVACS sets no sticky flag", model.sticky, 5'd0);
    expect_value("VVACS upper decision bits", model.r[16][31:16], 16'd0);

    // A whole step in four groups against the trellis by the state masks
    prog = new();
    for (int group = 0; group < 4; group++) prog.one(cas_enc::vvacs(20 + 2 * group, 1 + group, 9,
                                                                 16 + group, group));
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(1);
    model.load_program(prog);
    for (int trial = 0; trial < 20; trial++) begin
      logic [15:0] old_metric[64];
      logic [31:0] soft_word = $urandom();
      model.pc = prog.base;
      for (int state = 0; state < 64; state++) begin
        old_metric[state] = 16'($urandom());
        if (trial % 4 == 1) old_metric[state] = 16'h8000 + 16'($urandom_range(0, 1536)) - 16'd768;
        model.v[1+state/8][16*(state%8)+:16] = old_metric[state];
      end
      model.r[9] = soft_word;
      for (int group = 0; group < 4; group++) rec = model.step();
      for (int state = 0; state < 64; state++) begin
        int predecessor = state >> 1;
        logic [15:0] lower = old_metric[predecessor] +
            16'(mask_branch_metric(predecessor, state & 1, soft_word));
        logic [15:0] upper = old_metric[predecessor+32] +
            16'(mask_branch_metric(predecessor + 32, state & 1, soft_word));
        bit take_upper = $signed(16'(upper - lower)) > 0;
        int group = state >> 4;
        expect_value($sformatf("step %0d, new state %0d", trial, state),
                     model.v[20+state/8][16*(state%8)+:16], take_upper ? upper : lower);
        expect_value($sformatf("step %0d, decision of state %0d", trial, state),
                     model.r[16+group][state%16], take_upper);
      end
    end

    // Illegal forms and write conflicts of each destination
    begin
      logic [31:0] cases[$][$] = '{
          '{cas_enc::vvacs(11, 2, 5, 20, 1)},
          '{cas_enc::vvacs(10, 28, 5, 20, 1)},
          '{cas_enc::vvacs(10, 31, 5, 20, 1)},
          '{cas_enc::vvacs(10, 2, 5, 20, 1) | 32'h4},
          '{cas_enc::vvacs(10, 2, 5, 20, 1), cas_enc::v1("VMOV", 10, 1, 0)},
          '{cas_enc::vvacs(10, 2, 5, 20, 1), cas_enc::v1("VMOV", 11, 1, 0)},
          '{cas_enc::vvacs(10, 2, 5, 20, 1), cas_enc::r("ADD", 20, 1, 2)},
          '{cas_enc::vvacs(10, 2, 5, 20, 1), cas_enc::m_imm("LW", 20, 1, 0)},
          '{cas_enc::vvacs(10, 2, 5, 20, 1), cas_enc::m_imm("LW", 3, 20, 1)},
          '{cas_enc::vvacs(10, 2, 5, 20, 1), cas_enc::m_imm("VLD", 11, 1, 0)},
          '{cas_enc::vvacs(10, 2, 5, 20, 1), cas_enc::v1("VEXTR", 20, 1, 0)}
      };
      foreach (cases[index]) begin
        for (int build = 0; build < 2; build++) begin
          rec = step_bundle(cases[index], build, 1);
          expect_value($sformatf("VVACS illegal case %0d, build %0d", index, build),
                       {rec.trap, rec.commit, 5'(rec.cause)}, {1'b1, 1'b0, 5'd1});
        end
      end
    end

    // Legal neighbours: va of 27, and the scalar source equal to the destination
    load_bundle('{cas_enc::vvacs(0, 27, 20, 20, 3), cas_enc::v1("VMOV", 2, 1, 0),
                  cas_enc::r("ADD", 19, 20, 0)}, 0);
    model.r[20] = 32'h0000_0001;
    rec = model.step();
    expect_value("VVACS with va 27 commits", {rec.trap, rec.commit}, 2'b01);
    expect_value("VVACS reads its scalar before writing it", model.r[19], 32'h0000_0001);
  endtask

  // --------------------------------------------------------------------------
  // Hardware loops and tail masks
  // --------------------------------------------------------------------------
  task automatic check_loops();
    cas_prog   prog = new();
    cas_commit rec;
    // Plain loop of three, count zero, then an element loop of 13
    prog.add_ref(cas_enc::loopi(0, 0, 3, 0), "loop0_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::i("ADDI", 1, 1, 1));
    prog.label("loop0_end");
    prog.add_ref(cas_enc::loopi(0, 0, 0, 0), "skip_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::i("ADDI", 2, 2, 1));
    prog.label("skip_end");
    prog.li(3, 32'd13);
    prog.add_ref(cas_enc::loopr(1, 1, 3, 0), "elem_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::v0("VADD", 4, 4, 5));
    prog.label("elem_end");
    // Nested loops ending on one bundle
    prog.add_ref(cas_enc::loopi(0, 0, 2, 0), "nest_end", FIX_END);
    prog.stop();
    prog.add_ref(cas_enc::loopi(1, 0, 3, 0), "nest_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::i("ADDI", 6, 6, 1));
    prog.label("nest_end");
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(1);
    model.load_program(prog);
    model.v[5] = lanes(1, 1, 1, 1, 1, 1, 1, 1);
    while (model.pc != prog.addr_of("end") && model.bundles < 200) rec = model.step();
    expect_value("trip count 3", model.r[1], 32'd3);
    expect_value("trip count 0 skips", model.r[2], 32'd0);
    expect_value("element tail of 5", model.v[4], lanes(2, 2, 2, 2, 2, 1, 1, 1));
    expect_value("nested on one bundle", model.r[6], 32'd6);
    expect_value("loops inactive", {model.loop_active[0], model.loop_active[1]}, 2'b00);
  endtask

  // --------------------------------------------------------------------------
  // Traps, illegal bundles and the MPU
  // --------------------------------------------------------------------------
  task automatic check_traps();
    cas_prog prog = new();
    cas_commit rec;
    logic [31:0] bad_pc;
    prog.li(22, 32'h0004_0400);
    prog.li(20, cas_pkg::CTRL_BASE + 32'h5010);
    prog.one(cas_enc::m_imm("SW", 22, 20, 0));
    prog.li(21, 32'd1);
    prog.li(20, cas_pkg::CTRL_BASE + 32'h500C);
    prog.one(cas_enc::m_imm("SW", 21, 20, 0));
    prog.one(cas_enc::i("ADDI", 1, 0, 7));
    bad_pc = prog.here();
    prog.add(cas_enc::i("ADDI", 2, 0, 1));
    prog.add(cas_enc::i("ADDI", 3, 0, 1));
    prog.stop();
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(1);
    model.load_program(prog);
    for (int count = 0; count < 50; count++) begin
      rec = model.step();
      if (rec.trap) break;
    end
    expect_value("two scalar syllables are illegal", {rec.trap, 5'(rec.cause)}, {1'b1, 5'd1});
    expect_value("nothing of the bundle commits", model.r[2], 32'd0);
    expect_value("EPC", model.epc, bad_pc);
    expect_value("vector", model.pc, 32'h0004_0400);
    expect_value("IE cleared, PIE set", model.status_value() & 32'h7, 32'h6);

    // A second fault with IE clear stops the core
    rec = model.step();
    expect_value("double fault", {rec.double_fault, model.stopped}, 2'b11);
    expect_value("syndrome", model.fault_synd, {1'b1, 18'd0, 5'd1, 3'd0, 5'd1});

    // TRAP hands its signed imm12 to TVAL
    prog = new();
    prog.one(cas_enc::trap(12'hC38));
    bad_pc = prog.here();
    prog.one(cas_enc::trap(12'h5A5));
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(1);
    model.load_program(prog);
    rec = model.step();
    expect_value("TVAL of TRAP 0xC38", {rec.trap, 5'(rec.cause), model.tval},
                 {1'b1, 5'd8, 32'hFFFF_FC38});
    model.pc = bad_pc;
    rec = model.step();
    expect_value("TVAL of TRAP 0x5A5", {rec.trap, 5'(rec.cause), model.tval},
                 {1'b1, 5'd8, 32'h0000_05A5});

    // Unaligned vector load crossing into a denied granule
    prog = new();
    prog.li(1, 32'h0000_0038);
    prog.li(20, cas_pkg::CTRL_BASE + 32'h4100);
    prog.li(21, 32'h0000_0001);
    prog.one(cas_enc::m_imm("SW", 21, 20, 1));
    prog.li(21, 32'h0000_0000);
    prog.one(cas_enc::m_imm("SW", 21, 20, 1));
    prog.li(21, 32'h0000_0003);
    prog.one(cas_enc::m_imm("SW", 21, 20, 2));
    prog.li(21, 32'h0004_0001);
    prog.one(cas_enc::m_imm("SW", 21, 20, 1));
    prog.li(21, 32'h0004_FFC0);
    prog.one(cas_enc::m_imm("SW", 21, 20, 1));
    prog.li(21, 32'h0000_0007);
    prog.one(cas_enc::m_imm("SW", 21, 20, 0));
    prog.li(20, cas_pkg::CTRL_BASE + 32'h4000);
    prog.li(21, 32'h0000_0001);
    prog.one(cas_enc::m_imm("SW", 21, 20, 0));
    prog.li(21, 32'h0000_0001);
    prog.one(cas_enc::m_imm("VLD", 2, 1, 0, 1));
    prog.one(cas_enc::m_imm("VLD", 3, 1, 0));
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(1);
    model.load_program(prog);
    for (int addr = 0; addr < 32'h100; addr += 4) model.set_dtcm_word(addr, addr);
    model.p[1] = 8'h0F;
    for (int count = 0; count < 50; count++) begin
      rec = model.step();
      if (rec.trap) break;
    end
    expect_value("masked VLD inside the granule", model.v[2][63:0], {32'h3C, 32'h38});
    expect_value("crossing VLD faults", {rec.trap, 5'(rec.cause)}, {1'b1, 5'd5});
  endtask

  // --------------------------------------------------------------------------
  // Interrupt controller, priority stack and WFI
  // --------------------------------------------------------------------------
  function automatic cas_commit step_to(logic [31:0] addr);
    cas_commit rec;
    for (int count = 0; count < 200 && model.pc != addr; count++) rec = model.step();
    if (model.pc != addr) begin
      errors++;
      $display("[ERROR] model did not reach %08h", addr);
    end
    return rec;
  endfunction

  task automatic check_irq();
    localparam logic [31:0] IRQ = cas_pkg::CTRL_BASE + 32'h6000;
    localparam logic [31:0] TRAP = cas_pkg::CTRL_BASE + 32'h5000;
    cas_prog prog = new();
    cas_commit rec;
    logic [31:0] level_write, handler, setup, run_at, nest_start, nest_bundle, wfi_at;

    // Page registers
    prog.li(20, IRQ + 32'h4);
    prog.li(21, 32'h01FF_FFFF);
    prog.one(cas_enc::m_imm("SW", 21, 20, 3));
    prog.li(21, 32'h8765_4321);
    prog.one(cas_enc::m_imm("SW", 21, 20, 3));
    prog.li(21, 32'hFFFF_FFF3);
    prog.one(cas_enc::m_imm("SW", 21, 20, -6));
    prog.one(cas_enc::m_imm("LW", 10, 20, 3));
    prog.one(cas_enc::m_imm("LW", 12, 20, 3));
    prog.one(cas_enc::m_imm("LW", 11, 20, -7));
    prog.li(22, cas_pkg::CTRL_BASE + 32'h01C);
    prog.one(cas_enc::u("MOVI", 21, 1));
    prog.one(cas_enc::m_imm("SW", 21, 22, 0));
    prog.one(cas_enc::m_imm("LW", 13, 20, 0));
    prog.li(21, 32'h0100_FFFF);
    prog.one(cas_enc::m_imm("SW", 21, 20, 0));
    prog.one(cas_enc::m_imm("LW", 14, 20, 0));
    level_write = prog.here();
    prog.one(cas_enc::i("ADDI", 20, 20, 8));
    prog.one(cas_enc::m_imm("SW", 21, 20, 0));

    // Vector, IE and an interrupt point
    handler = prog.here();
    prog.one(cas_enc::nop());
    prog.one(cas_enc::rett());
    setup = prog.here();
    prog.li(20, TRAP + 32'h10);
    prog.li(21, handler);
    prog.one(cas_enc::m_imm("SW", 21, 20, 0));
    prog.li(20, TRAP + 32'h0C);
    prog.one(cas_enc::u("MOVI", 21, 1));
    prog.one(cas_enc::m_imm("SW", 21, 20, 0));
    run_at = prog.here();
    prog.one(cas_enc::i("ADDI", 1, 1, 1));
    prog.one(cas_enc::i("ADDI", 1, 1, 1));

    // RETT with INTERRUPT written by its own bundle and an empty stack
    nest_start = prog.here();
    prog.li(20, TRAP + 32'h04);
    prog.li(21, 32'h8000_0002);
    nest_bundle = prog.here();
    prog.add(cas_enc::m_imm("SW", 21, 20, 0));
    prog.add(cas_enc::rett());
    prog.stop();
    wfi_at = prog.here();
    prog.one(cas_enc::wfi());
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(1);
    model.load_program(prog);
    model.irq_lines = 16'h8001;
    model.ie        = 1;

    rec = step_to(level_write);
    expect_value("IRQ_ENABLE", model.r[10], 32'h01FF_FFFF);
    expect_value("IRQ_PRIO[3] keeps sources 24 and 25 only", model.r[11], 32'hF3);
    expect_value("IRQ_PRIO[0]", model.r[12], 32'h8765_4321);
    expect_value("doorbell and lines pending", model.r[13], 32'h0100_8001);
    expect_value("W1C clears the doorbell, not the lines", model.r[14], 32'h0000_8001);
    rec = model.step();
    rec = model.step();
    expect_value("IRQ_LEVEL write refused", {rec.trap, 5'(rec.cause)}, {1'b1, 5'd7});

    model.pc = setup;
    model.ie = 1;
    rec = step_to(run_at);
    expect_value("source 0 priority", model.irq_priority(0), 4'h1);
    expect_value("line 0 wins over line 15 at priority 0", model.irq_winner(
                 model.irq_eligible(model.irq_pending())), 0);
    model.irq_latched[24] = 1'b1;
    model.irq_prio[3] = 32'h3;
    model.irq_prio[1] = 32'h3000_0000;
    expect_value("tie goes to the lower source", model.irq_winner(
                 model.irq_eligible(model.irq_pending())), 15);

    // Two nested entries and their returns
    rec = model.interrupt(15);
    expect_value("EPC of an entry", model.epc, run_at);
    expect_value("CAUSE of an entry", model.cause_reg, 32'h8000_000F);
    expect_value("TVAL of an entry", model.tval, run_at);
    expect_value("next of an entry", {rec.next_pc, model.pc}, {handler, handler});
    expect_value("level after one entry", model.irq_level_value(), 32'h0000_0103);
    model.irq_prio[0] = 32'h0000_0009;
    model.ie = 1;
    rec = model.interrupt(0);
    expect_value("level after two entries", model.irq_level_value(), 32'h0000_0209);
    expect_value("active after two entries", model.irq_active(), 32'h0000_0208);
    expect_value("nothing above level 9", model.irq_winner(model.irq_eligible(model.irq_pending())),
                 -1);
    rec = model.step();
    rec = model.step();
    expect_value("RETT pops", {rec.irq_pop, model.irq_level_value()}, {1'b1, 32'h0000_0103});
    model.pc = handler;
    rec = model.step();
    rec = model.step();
    expect_value("second RETT pops", {rec.irq_pop, model.irq_level_value()}, {1'b1, 32'h0});

    // INTERRUPT written by the RETT bundle itself neither faults nor pops,
    // because both use TRAP_CAUSE from before the bundle
    model.pc = nest_start;
    model.ie = 1;
    model.cause_reg = 32'h0;
    rec = step_to(nest_bundle);
    rec = model.step();
    expect_value("RETT after its own INTERRUPT write", {rec.trap, rec.commit, rec.irq_pop}, 3'b010);
    expect_value("CAUSE written by the RETT bundle", model.cause_reg, 32'h8000_0002);

    // NEST_FAULT changes nothing
    model.pc = nest_bundle;
    model.ie = 1;
    model.cause_reg = 32'h8000_0001;
    rec = model.step();
    expect_value("NEST_FAULT", {rec.trap, rec.commit, 5'(rec.cause)}, {2'b10, 5'd10});
    expect_value("NEST_FAULT leaves CAUSE at its code", model.cause_reg, 32'd10);

    // WFI waits in supervisor mode and is privileged in user mode
    model.pc = wfi_at;
    rec = model.step();
    expect_value("WFI commits and waits", {rec.commit, rec.wfi, model.waiting}, 3'b111);
    expect_value("WFI falls through", model.pc, wfi_at + 32'd4);
    model.pc = wfi_at;
    model.priv = 0;
    model.ie = 1;
    rec = model.step();
    expect_value("WFI in user mode", {rec.trap, 5'(rec.cause)}, {1'b1, 5'd2});

    // Core reset clears the controller but not the lines
    model.irq_stack.push_back(4'd2);
    model.core_reset();
    expect_value("IRQ state after core reset", {model.irq_enable, model.irq_level_value(),
                 model.irq_pending()}, {25'd0, 32'd0, 25'h0008001});
  endtask

  // --------------------------------------------------------------------------
  // Radix-4 FFT butterfly
  // --------------------------------------------------------------------------
  // Output m as the four-point DFT sum of x[n] times (-j)^(mn), or (+j)^(mn)
  // for the inverse, with rounding by a real floor. Written apart from the
  // model's butterfly form on purpose.
  function automatic logic [15:0] dft_part(logic [127:0] x[4], int k, int m, bit inverse,
                                           bit imaginary, int shift, ref bit clamp);
    longint re = 0;
    longint im = 0;
    longint z;
    for (int n = 0; n < 4; n++) begin
      longint xr = longint'($signed(x[n][32*k+:16]));
      longint xi = longint'($signed(x[n][32*k+16+:16]));
      int power = (m * n * (inverse ? 1 : 3)) % 4;
      case (power)
        0: begin
          re += xr;
          im += xi;
        end
        1: begin
          re -= xi;
          im += xr;
        end
        2: begin
          re -= xr;
          im -= xi;
        end
        default: begin
          re += xi;
          im -= xr;
        end
      endcase
    end
    z = imaginary ? im : re;
    if (shift > 0) z = longint'($floor(real'(z) / real'(longint'(1) <<< shift) + 0.5));
    if (z > 32767) begin
      clamp = 1;
      z = 32767;
    end else if (z < -32768) begin
      clamp = 1;
      z = -32768;
    end
    return 16'(z);
  endfunction

  // A new model holding one syllable
  function automatic void load_one(logic [31:0] word, bit build_m = 1);
    load_bundle('{word}, build_m);
  endfunction

  task automatic check_fft();
    cas_prog   prog;
    cas_commit rec;
    logic [127:0] worst[4];
    logic [127:0] x[4];

    // Worked example of the ISA in element 0, half 1, s = 1, both directions
    for (int inverse = 0; inverse < 2; inverse++) begin
      load_one(cas_enc::vfft4(10, 2, 4, 1, inverse, 1));
      model.v[2] = lanes(100, 200, 0, 0, 0, 0, 0, 0);
      model.v[3] = lanes(10, 20, 0, 0, 0, 0, 0, 0);
      model.v[4] = lanes(30, 40, 0, 0, 0, 0, 0, 0);
      model.v[5] = lanes(1, 2, 0, 0, 0, 0, 0, 0);
      rec = model.step();
      if (!inverse) begin
        expect_value("worked example, y2", model.v[10], lanes(60, 109, 0, 0, 0, 0, 0, 0));
        expect_value("worked example, y3", model.v[11], lanes(26, 85, 0, 0, 0, 0, 0, 0));
      end else begin
        // R(b1) = (-18, 9), so y1 and y3 trade places: y3 = (88, 151)
        expect_value("worked example inverse, y2", model.v[10], lanes(60, 109, 0, 0, 0, 0, 0, 0));
        expect_value("worked example inverse, y3", model.v[11], lanes(44, 76, 0, 0, 0, 0, 0, 0));
      end
      expect_value("worked example, two writes", rec.vw.size(), 2);
      expect_value("worked example, no flag", model.sticky, 5'd0);
    end
    load_one(cas_enc::vfft4(10, 2, 4, 0, 0, 0));
    model.v[2] = lanes(100, 200, 0, 0, 0, 0, 0, 0);
    model.v[3] = lanes(10, 20, 0, 0, 0, 0, 0, 0);
    model.v[4] = lanes(30, 40, 0, 0, 0, 0, 0, 0);
    model.v[5] = lanes(1, 2, 0, 0, 0, 0, 0, 0);
    rec = model.step();
    expect_value("worked example exact, y0", model.v[10], lanes(141, 262, 0, 0, 0, 0, 0, 0));
    expect_value("worked example exact, y1", model.v[11], lanes(88, 151, 0, 0, 0, 0, 0, 0));

    // Saturating case of the ISA in every element
    worst[0] = {4{16'sd32767, 16'sd32767}};
    worst[1] = {4{16'sd32767, -16'sd32767}};
    worst[2] = {4{-16'sd32767, -16'sd32767}};
    worst[3] = {4{-16'sd32767, 16'sd32767}};
    prog = new();
    prog.one(cas_enc::vfft4(10, 2, 4, 0, 0, 2));
    prog.one(cas_enc::vfft4(12, 2, 4, 1, 0, 1));
    prog.one(cas_enc::csrr(20, cas_pkg::CSR_STICKY));
    prog.one(cas_enc::vfft4(14, 2, 4, 0, 0, 1));
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(0);
    model.load_program(prog);
    foreach (worst[n]) model.v[2+n] = worst[n];
    rec = model.step();
    expect_value("saturating case s = 2, y0", model.v[10], '0);
    expect_value("saturating case s = 2, y1", model.v[11], {8{16'sd32767}});
    expect_value("saturating case s = 2, no flag", model.sticky, 5'd0);
    rec = model.step();
    expect_value("saturating case s = 1 half 1, y2", model.v[12], '0);
    expect_value("saturating case s = 1 half 1, y3", model.v[13], '0);
    expect_value("saturating case, y1 would clamp", rec.fft_clamp, 8'b0000_1100);
    rec = model.step();
    expect_value("saturating case s = 1 half 1, no flag", model.r[20], 32'd0);
    rec = model.step();
    expect_value("saturating case s = 1 half 0, y1", model.v[15], {8{16'sd32767}});
    expect_value("saturating case s = 1 half 0, flag", model.sticky, 5'b00100);

    // Extreme sums: -131,072 at s = 2 rounds to -32,768 with no clamp, and
    // 131,070 rounds to 32,768 and clamps
    load_one(cas_enc::vfft4(10, 2, 4, 0, 0, 2));
    model.v[2] = lanes(-32768, -32768, 32767, 0, 0, 0, 0, 0);
    model.v[3] = lanes(-32768, -32768, 0, 32767, 0, 0, 0, 0);
    model.v[4] = lanes(-32768, -32768, -32768, 0, 0, 0, 0, 0);
    model.v[5] = lanes(-32768, -32768, 0, -32768, 0, 0, 0, 0);
    rec = model.step();
    expect_value("sum -131072 at s = 2", model.v[10][31:0], {-16'sd32768, -16'sd32768});
    expect_value("sum 131070 at s = 2", model.v[11][47:32], 16'sd32767);
    expect_value("sum 131070 at s = 2 clamps", model.sticky, 5'b00100);

    // Predicate p1 = 0x96 keeps the disabled lanes of both registers
    load_one(cas_enc::vfft4(10, 2, 4, 1, 0, 3, 1));
    foreach (worst[n]) model.v[2+n] = worst[n];
    model.v[10] = lanes(1, 2, 3, 4, 5, 6, 7, 8);
    model.v[11] = lanes(-1, -2, -3, -4, -5, -6, -7, -8);
    model.p[1]  = 8'h96;
    rec = model.step();
    for (int i = 0; i < 8; i++) begin
      bit on = (8'h96 >> i) & 1;
      expect_value($sformatf("predicated vd lane %0d", i), model.v[10][16*i+:16],
                   on ? 16'd0 : 16'(i + 1));
      expect_value($sformatf("predicated vd + 1 lane %0d", i), model.v[11][16*i+:16],
                   on ? 16'd0 : 16'(-(i + 1)));
    end

    // In-place pair: half 1 after half 0 on v0 reads the new v0 and v1
    prog = new();
    prog.one(cas_enc::vfft4(0, 0, 2, 0, 0, 0));
    prog.one(cas_enc::vfft4(4, 0, 2, 1, 0, 0));
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(1);
    model.load_program(prog);
    model.v[0] = lanes(1, 0, 0, 0, 0, 0, 0, 0);
    model.v[1] = '0;
    model.v[2] = '0;
    model.v[3] = '0;
    rec = model.step();
    rec = model.step();
    expect_value("in-place pair, y0", model.v[0], lanes(1, 0, 0, 0, 0, 0, 0, 0));
    expect_value("in-place pair, y1", model.v[1], lanes(1, 0, 0, 0, 0, 0, 0, 0));
    expect_value("in-place pair, y2 from the new sources", model.v[4], '0);
    expect_value("in-place pair, y3 from the new sources", model.v[5], lanes(1, 1, 0, 0, 0, 0, 0, 0));

    // Random operands against the DFT form
    for (int trial = 0; trial < 400; trial++) begin
      int half = $urandom_range(0, 1);
      int inverse = $urandom_range(0, 1);
      int shift = $urandom_range(0, 3);
      int pred = $urandom_range(0, 7);
      logic [7:0] mask = (pred == 0) ? 8'hFF : 8'($urandom());
      logic [127:0] old[2];
      bit flag = 0;
      load_one(cas_enc::vfft4(20, 8, 12, half, inverse, shift, pred), trial % 2);
      foreach (x[n]) begin
        for (int i = 0; i < 8; i++) begin
          case ($urandom_range(0, 5))
            0:       x[n][16*i+:16] = 16'sd32767;
            1:       x[n][16*i+:16] = -16'sd32768;
            2:       x[n][16*i+:16] = 16'(32767 - $urandom_range(0, 300));
            3:       x[n][16*i+:16] = 16'(-32768 + $urandom_range(0, 300));
            default: x[n][16*i+:16] = 16'($urandom());
          endcase
        end
      end
      model.v[8]  = x[0];
      model.v[9]  = x[1];
      model.v[12] = x[2];
      model.v[13] = x[3];
      old[0]      = {$urandom(), $urandom(), $urandom(), $urandom()};
      old[1]      = {$urandom(), $urandom(), $urandom(), $urandom()};
      model.v[20] = old[0];
      model.v[21] = old[1];
      if (pred != 0) model.p[pred] = mask;
      rec = model.step();
      for (int target = 0; target < 2; target++) begin
        logic [127:0] expected = old[target];
        for (int k = 0; k < 4; k++) begin
          for (int part = 0; part < 2; part++) begin
            bit clamp = 0;
            logic [15:0] value = dft_part(x, k, 2 * half + target, inverse, part, shift, clamp);
            if (!mask[2*k+part]) continue;
            expected[16*(2*k+part)+:16] = value;
            if (clamp) flag = 1;
          end
        end
        expect_value($sformatf("trial %0d, half %0d inverse %0d shift %0d, register %0d", trial,
                               half, inverse, shift, target), model.v[20+target], expected);
      end
      expect_value($sformatf("trial %0d, STICKY.VALU", trial), model.sticky, flag ? 5'b00100 : 5'd0);
    end

    // Illegal forms and write conflicts in both builds
    begin
      logic [31:0] cases[$][$] = '{
          '{cas_enc::vfft4(11, 2, 4, 0, 0, 0)},
          '{cas_enc::vfft4(10, 3, 4, 1, 0, 1)},
          '{cas_enc::vfft4(10, 2, 5, 0, 1, 2)},
          '{cas_enc::vfft4(31, 31, 31, 1, 1, 3)},
          '{cas_enc::vfft4(10, 2, 4, 0, 0, 0), cas_enc::v1("VMOV", 10, 1, 0)},
          '{cas_enc::vfft4(10, 2, 4, 0, 0, 0), cas_enc::v1("VMOV", 11, 1, 0)},
          '{cas_enc::vfft4(10, 2, 4, 0, 0, 0), cas_enc::m_imm("VLD", 11, 1, 0)}
      };
      foreach (cases[index]) begin
        for (int build = 0; build < 2; build++) begin
          rec = step_bundle(cases[index], build);
          expect_value($sformatf("VFFT4 illegal case %0d, build %0d", index, build),
                       {rec.trap, rec.commit, 5'(rec.cause)}, {1'b1, 1'b0, 5'd1});
        end
      end
    end

    // Legal neighbours: sources beside a V1 write of a source, build N
    rec = step_bundle('{cas_enc::vfft4(2, 2, 4, 1, 1, 3), cas_enc::v1("VMOV", 4, 2, 0)}, 0);
    expect_value("VFFT4 beside a write of its source commits in build N", {rec.trap, rec.commit},
                 2'b01);
  endtask

  // --------------------------------------------------------------------------
  // QPP engines
  // --------------------------------------------------------------------------
  // pi(i) = (55 i + 84 i^2) mod 1008 for i = 0 to 55, eight a row, and the
  // lane increments 8 f1 + 16 f2 i + 64 f2 mod 1008 at i = 0 to 7 and 8 to 15,
  // computed in Python from the closed forms
  localparam int QPP_K = 1008;
  localparam int QPP_E = 672;
  localparam int QPP_PI[7][8] = '{
      '{0, 139, 446, 921, 556, 359, 330, 469},
      '{776, 243, 886, 689, 660, 799, 98, 573},
      '{208, 11, 990, 121, 428, 903, 538, 341},
      '{312, 451, 758, 225, 868, 671, 642, 781},
      '{80, 555, 190, 1001, 972, 103, 410, 885},
      '{520, 323, 294, 433, 740, 207, 850, 653},
      '{624, 763, 62, 537, 172, 983, 954, 85}
  };
  localparam int QPP_H0[8] = '{776, 104, 440, 776, 104, 440, 776, 104};
  localparam int QPP_H1[8] = '{440, 776, 104, 440, 776, 104, 440, 776};
  localparam logic [31:0] QPP_BASE = 32'h0000_8000;

  function automatic logic [127:0] row(int values[8]);
    logic [127:0] value = '0;
    foreach (values[index]) value[16*index+:16] = 16'(values[index]);
    return value;
  endfunction

  // Element e of the block holds e, so a gather returns its own indices
  function automatic void index_block(logic [31:0] base, int size);
    for (int element = 0; element < size; element++) begin
      logic [15:0] value = 16'(element);
      model.write8(base + 32'(8 * element), value[7:0]);
      model.write8(base + 32'(8 * element) + 32'd1, value[15:8]);
    end
  endfunction

  // Lane update at E = 672 through setup, six gathers and the readbacks
  task automatic check_qpp_sequence(bit build_m);
    cas_prog prog = new();
    logic [127:0] indices;
    logic [127:0] steps;
    string tag = build_m ? "M" : "N";

    // P and H with junk in bits 15:13, which QSETP and QSETH ignore
    indices = row(QPP_PI[0]);
    steps   = row(QPP_H0);
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      indices[16*lane_index+13+:3] = 3'(lane_index + 1);
      steps[16*lane_index+13+:3]   = 3'(7 - lane_index);
    end
    prog.li(1, 32'h0000_0100);
    prog.one(cas_enc::m_imm("VLD", 1, 1, 1));
    prog.one(cas_enc::m_imm("VLD", 2, 1, 0));
    prog.li(2, QPP_BASE);
    prog.li(3, {3'b101, 13'(QPP_E), 3'b110, 13'(QPP_K)});
    prog.add(cas_enc::qsetb(0, 2, 3));
    prog.add(cas_enc::qsetp(1, 1));
    prog.stop();
    prog.add(cas_enc::qsetp(0, 1));
    prog.add(cas_enc::qgetb(20, 1));
    prog.stop();
    prog.one(cas_enc::qseth(0, 2));
    prog.one(cas_enc::vldq(10, 0));
    prog.one(cas_enc::qgeth(20, 0));
    for (int access = 1; access < 6; access++) prog.one(cas_enc::vldq(10 + access, 0));
    prog.one(cas_enc::qgetp(21, 0));
    prog.one(cas_enc::qgetb(22, 0));
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
    model = new(build_m);
    model.load_program(prog);
    model.set_dtcm_word(32'h100, indices[31:0]);
    model.set_dtcm_word(32'h104, indices[63:32]);
    model.set_dtcm_word(32'h108, indices[95:64]);
    model.set_dtcm_word(32'h10C, indices[127:96]);
    model.set_dtcm_word(32'h110, steps[31:0]);
    model.set_dtcm_word(32'h114, steps[63:32]);
    model.set_dtcm_word(32'h118, steps[95:64]);
    model.set_dtcm_word(32'h11C, steps[127:96]);
    index_block(QPP_BASE, QPP_K);
    while (model.pc != prog.addr_of("end") && !model.stopped && model.bundles < 100)
    void'(model.step());
    for (int access = 0; access < 6; access++) begin
      expect_value($sformatf("%s: gather %0d at E = 672", tag, access), model.v[10+access],
                   row(QPP_PI[access]));
    end
    expect_value({tag, ": QGETH after one gather"}, model.v[20], row(QPP_H1));
    expect_value({tag, ": QGETP after six gathers"}, model.v[21], row(QPP_PI[6]));
    expect_value({tag, ": QGETB BASE"}, model.r[22], QPP_BASE);
    expect_value({tag, ": QGETB E and K"}, model.r[23], {3'd0, 13'(QPP_E), 3'd0, 13'(QPP_K)});
    expect_value({tag, ": QGETB of the other engine"}, {model.r[21], model.r[20]}, 64'd0);
    expect_value({tag, ": no warning"}, model.warnings.size(), 0);
  endtask

  // Engine 0 with P = pi(0..7) of K = 1008, set in the model directly
  function automatic void qpp_state(logic [31:0] base, int engine = 0);
    model.qpp_base[engine] = base;
    model.qpp_k[engine]    = 13'(QPP_K);
    model.qpp_e[engine]    = 13'(QPP_E);
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      model.qpp_p[engine][lane_index] = 13'(QPP_PI[0][lane_index]);
      model.qpp_h[engine][lane_index] = 13'(QPP_H0[lane_index]);
    end
  endfunction

  function automatic logic [103:0] lane_state(int engine);
    logic [103:0] value;
    for (int lane_index = 0; lane_index < 8; lane_index++)
    value[13*lane_index+:13] = model.qpp_p[engine][lane_index];
    return value;
  endfunction

  // One access against an expected cause and TVAL. A fault leaves P alone,
  // an access without one advances it to the second row.
  task automatic qpp_case(string what, logic [31:0] word, int cause, logic [31:0] tval);
    logic [103:0] saved = lane_state(0);
    cas_commit rec = model.step();
    if (cause == 0) begin
      expect_value({what, ": commits"}, {rec.commit, rec.trap}, 2'b10);
      expect_value({what, ": lane 0 advances"}, model.qpp_p[0][0], 13'(QPP_PI[1][0]));
    end else begin
      expect_value({what, ": cause"}, {rec.trap, 5'(rec.cause)}, {1'b1, 5'(cause)});
      expect_value({what, ": TVAL"}, rec.tval, tval);
      expect_value({what, ": engine kept"}, lane_state(0), saved);
    end
  endtask

  // Region 0 from the window base to the given limit offset, region 1 after
  // it to its own limit offset when that is not 0
  task automatic qpp_mpu_case(string what, logic [31:0] word, logic [31:0] first_limit,
                              logic [31:0] first_sup, logic [31:0] second_limit, int cause);
    load_one(word);
    qpp_state(QPP_BASE);
    index_block(QPP_BASE, QPP_K);
    model.mpu_ctrl     = 32'd1;
    model.rgn_base[0]  = QPP_BASE | 32'd1;
    model.rgn_limit[0] = QPP_BASE + first_limit;
    model.rgn_sup[0]   = first_sup;
    model.rgn_base[1]  = (QPP_BASE + first_limit + 32'h40) | ((second_limit != 0) ? 32'd1 : 32'd0);
    model.rgn_limit[1] = QPP_BASE + second_limit;
    model.rgn_sup[1]   = 32'h3;
    model.rgn_base[2]  = cas_pkg::ITCM_BASE | 32'd1;
    model.rgn_limit[2] = cas_pkg::ITCM_BASE + cas_pkg::ITCM_SIZE - 32'd64;
    model.rgn_sup[2]   = 32'h4;
    qpp_case(what, word, cause, QPP_BASE);
  endtask

  task automatic check_qpp_checks();
    logic [31:0] window_base;

    // Before any setup every field is 0, so an access faults on lane 0
    load_one(cas_enc::vldq(4, 0));
    expect_value("reset state", {model.qpp_base[0], model.qpp_k[1], model.qpp_h[1][7]}, '0);
    qpp_case("access before setup", cas_enc::vldq(4, 0), 11, 32'h0);

    // 1 odd BASE, whatever else is wrong
    load_one(cas_enc::vldq(4, 0));
    qpp_state(QPP_BASE + 32'd1);
    model.qpp_p[0][3] = 13'd5000;
    qpp_case("odd BASE", cas_enc::vldq(4, 0), 4, QPP_BASE + 32'd1);

    // 2 range: lane 3 at K, lowest offending lane wins over lane 6
    load_one(cas_enc::vldq(4, 0));
    qpp_state(QPP_BASE);
    model.qpp_p[0][3] = 13'(QPP_K);
    model.qpp_p[0][6] = 13'd8191;
    qpp_case("P at K", cas_enc::vldq(4, 0), 11, QPP_BASE + 32'(8 * QPP_K));

    // Disabled offenders are not checked, and the engine still advances
    load_one(cas_enc::vldq(4, 0, 1));
    qpp_state(QPP_BASE);
    index_block(QPP_BASE, QPP_K);
    model.p[1]        = 8'hB7;
    model.qpp_p[0][3] = 13'(QPP_K);
    model.qpp_p[0][6] = 13'd8191;
    model.v[4]        = '1;
    void'(model.step());
    expect_value("offenders masked, gather", model.v[4], lanes(0, 139, 446, -1, 556, 359, -1, 469));
    expect_value("offenders masked, lane 0 advanced", model.qpp_p[0][0], 13'(QPP_PI[1][0]));
    expect_value("offenders masked, lane 3 advanced", model.qpp_p[0][3], 13'd776);

    // 2 residue: lane 5 repeats the residue of lane 2, lane 6 is out of range
    load_one(cas_enc::vldq(4, 0));
    qpp_state(QPP_BASE);
    model.qpp_p[0][5] = 13'(QPP_PI[0][2] + 8);
    model.qpp_p[0][6] = 13'(QPP_K + 1);
    qpp_case("repeated residue", cas_enc::vldq(4, 0), 11,
             QPP_BASE + 32'(8 * (QPP_PI[0][2] + 8)));

    // Lane 2 disabled leaves lane 5 alone, and lane 6 offends
    load_one(cas_enc::vldq(4, 0, 2));
    qpp_state(QPP_BASE);
    model.p[2]        = 8'hFB;
    model.qpp_p[0][5] = 13'(QPP_PI[0][2] + 8);
    model.qpp_p[0][6] = 13'(QPP_K + 1);
    qpp_case("residue partner disabled", cas_enc::vldq(4, 0, 2), 11,
             QPP_BASE + 32'(8 * (QPP_K + 1)));

    // A K that is not a multiple of 8 repeats a residue: 0 and 8 in K = 12
    load_one(cas_enc::vldq(4, 0));
    qpp_state(QPP_BASE);
    model.qpp_k[0] = 13'd12;
    for (int lane_index = 0; lane_index < 8; lane_index++)
    model.qpp_p[0][lane_index] = 13'(lane_index);
    model.qpp_p[0][7] = 13'd8;
    qpp_case("K of 12", cas_enc::vldq(4, 0), 11, QPP_BASE + 32'd64);

    // 3 window past the DTCM end, for both builds and both directions
    for (int build_m = 0; build_m < 2; build_m++) begin
      logic [31:0] size = build_m ? cas_pkg::DTCM_SIZE_M : cas_pkg::DTCM_SIZE_N;
      window_base = size - 32'(8 * QPP_K) + 32'd8;
      load_one(cas_enc::vldq(4, 0), build_m);
      qpp_state(window_base);
      qpp_case($sformatf("window 1 past the end, build %0d", build_m), cas_enc::vldq(4, 0), 5,
               window_base);
      load_one(cas_enc::vstq(4, 0), build_m);
      qpp_state(window_base);
      qpp_case($sformatf("scatter window 1 past the end, build %0d", build_m), cas_enc::vstq(4, 0),
               6, window_base);
      load_one(cas_enc::vldq(4, 0), build_m);
      qpp_state(window_base - 32'd2);
      index_block(window_base - 32'd2, QPP_K);
      qpp_case($sformatf("window ending on the last byte, build %0d", build_m), cas_enc::vldq(4, 0),
               0, 0);
    end

    // The window is computed without wrap
    load_one(cas_enc::vldq(4, 0));
    qpp_state(32'hFFFF_E000);
    qpp_case("window past 2^32", cas_enc::vldq(4, 0), 5, 32'hFFFF_E000);

    // 4 MPU: two adjacent granting regions do not make one window
    qpp_mpu_case("window over two regions", cas_enc::vldq(4, 0), 32'h0FC0, 32'h3, 32'h3FC0, 5);
    qpp_mpu_case("window in one read-only region", cas_enc::vldq(4, 0), 32'h1F40, 32'h1, 32'h0, 0);
    qpp_mpu_case("scatter in one read-only region", cas_enc::vstq(4, 0), 32'h1F40, 32'h1, 32'h0, 6);
    qpp_mpu_case("window one granule past the region", cas_enc::vldq(4, 0), 32'h1F00, 32'h3, 32'h0,
                 5);
    qpp_mpu_case("second region not enabled", cas_enc::vstq(4, 0), 32'h0FC0, 32'h3, 32'h0, 6);

    // No enabled lane: no check, no access, but the engine advances
    load_one(cas_enc::vldq(4, 0, 3));
    qpp_state(QPP_BASE + 32'd1);
    model.qpp_k[0]  = '0;
    model.p[3]      = 8'h00;
    model.v[4]      = 128'h1234;
    qpp_case("no enabled lane", cas_enc::vldq(4, 0, 3), 0, 0);
    expect_value("no enabled lane, register kept", model.v[4], 128'h1234);
    expect_value("no enabled lane, P + H with K = 0", model.qpp_p[0][1], 13'(QPP_PI[0][1] +
                                                                            QPP_H0[1]));

    // The tail mask disables lanes like the predicate
    load_one(cas_enc::vldq(4, 0));
    qpp_state(QPP_BASE);
    model.qpp_p[0][7] = 13'd8000;
    model.loop_active[0] = 1;
    model.loop_elem[0]   = 1;
    model.loop_count[0]  = 32'd7;
    model.loop_start[0]  = cas_pkg::ITCM_BASE;
    model.loop_end[0]    = cas_pkg::ITCM_BASE + 32'd4;
    qpp_case("tail mask of 7", cas_enc::vldq(4, 0), 0, 0);
  endtask

  // Bundle rules 7 and 8, QGETB pairs, fields that must be zero, VEXTR in V0
  task automatic check_qpp_bundles();
    logic [31:0] illegal_bundles[$][$];
    logic [31:0] legal_bundles[$][$];
    illegal_bundles = '{
        '{cas_enc::vldq(1, 0), cas_enc::vldq(2, 1)},
        '{cas_enc::vldq(1, 0), cas_enc::vstq(2, 1)},
        '{cas_enc::vstq(1, 0), cas_enc::m_imm("LW", 10, 1, 0)},
        '{cas_enc::m_imm("VST", 3, 1, 0), cas_enc::vldq(1, 1)},
        '{cas_enc::qsetp(0, 1), cas_enc::qgeth(2, 0)},
        '{cas_enc::vldq(1, 1), cas_enc::qgetb(10, 1)},
        '{cas_enc::qgetb(11, 0)},
        '{cas_enc::qgetb(10, 0), cas_enc::i("ADDI", 11, 0, 1)},
        '{cas_enc::vldq(5, 0), cas_enc::v1("VMOV", 5, 1, 0)},
        '{cas_enc::qgetp(5, 0), cas_enc::qgeth(5, 1)},
        '{cas_enc::q("QSETB", 0, 1, 2, 0, 1)},
        '{cas_enc::q("QGETP", 3, 0, 0, 1, 4)},
        '{cas_enc::q("VLDQ", 3, 1, 0, 0)},
        '{cas_enc::q("VSTQ", 3, 0, 2, 1)},
        '{cas_enc::q("QSETB", 3, 1, 2, 0)},
        '{cas_enc::q("QSETP", 3, 1, 0, 0)},
        '{cas_enc::q("QGETB", 4, 0, 1, 0)},
        '{cas_enc::vldq(1, 0) | 32'h0000_0008},
        '{cas_enc::qsetb(1, 1, 2) | 32'h0000_0020},
        '{{1'b0, 3'd1, 6'h18, 22'd0}},
        '{cas_enc::v0("VEXTR", 10, 1, 0, 8)}
    };
    legal_bundles = '{
        '{cas_enc::vldq(1, 0), cas_enc::qgetp(2, 1)},
        '{cas_enc::qsetb(1, 1, 2), cas_enc::vstq(3, 0)},
        '{cas_enc::qgetb(10, 0), cas_enc::qgetb(12, 1)},
        '{
            cas_enc::vldq(1, 1, 0),
            cas_enc::v0("VEXTR", 10, 1, 0, 7),
            cas_enc::v1("VEXTR", 11, 1, 0, 0)
        }
    };
    foreach (illegal_bundles[case_index]) begin
      for (int build_m = 0; build_m < 2; build_m++) begin
        cas_commit rec = step_bundle(illegal_bundles[case_index], build_m);
        expect_value($sformatf("illegal QPP bundle %0d, build %0d", case_index, build_m),
                     {rec.trap, 5'(rec.cause)}, {1'b1, 5'd1});
      end
    end

    // Legal forms may still fault on the engine state
    foreach (legal_bundles[case_index]) begin
      cas_commit rec = step_bundle(legal_bundles[case_index], 0);
      expect_value($sformatf("legal QPP bundle %0d", case_index),
                   rec.cause == cas_pkg::CAUSE_ILLEGAL, 1'b0);
    end

    // VEXTR in V0 sign-extends its lane and skips a disabled one, in both builds
    for (int build_m = 0; build_m < 2; build_m++) begin
      cas_prog prog = new();
      prog.add(cas_enc::v0("VEXTR", 10, 3, 0, 6));
      prog.add(cas_enc::v1("VEXTR", 11, 3, 0, 1));
      prog.stop();
      prog.one(cas_enc::v0("VEXTR", 12, 3, 0, 2, 4));
      prog.label("end");
      prog.one(cas_enc::j("J", 0));
      prog.finish();
      model = new(build_m);
      model.load_program(prog);
      model.v[3]  = lanes(1, -2, 3, 4, 5, 6, -32768, 8);
      model.p[4]  = 8'hFB;
      model.r[12] = 32'h1111_2222;
      while (model.pc != prog.addr_of("end") && !model.stopped && model.bundles < 10)
      void'(model.step());
      expect_value($sformatf("VEXTR in V0, lane 6, build %0d", build_m), model.r[10],
                   32'hFFFF_8000);
      expect_value($sformatf("VEXTR in V1 beside it, build %0d", build_m), model.r[11],
                   32'hFFFF_FFFE);
      expect_value($sformatf("VEXTR in V0, disabled lane, build %0d", build_m), model.r[12],
                   32'h1111_2222);
    end
  endtask

  // Debug words of the engines
  task automatic check_qpp_debug();
    model = new(1);
    qpp_state(32'h1234_5678, 1);
    expect_value("debug BASE of Q1", model.qpp_debug_read(16), 32'h1234_5678);
    expect_value("debug E and K of Q1", model.qpp_debug_read(17), {3'd0, 13'd672, 3'd0, 13'd1008});
    expect_value("debug P[3:2] of Q1", model.qpp_debug_read(19),
                 {3'd0, 13'(QPP_PI[0][3]), 3'd0, 13'(QPP_PI[0][2])});
    expect_value("debug H[7:6] of Q1", model.qpp_debug_read(25),
                 {3'd0, 13'(QPP_H0[7]), 3'd0, 13'(QPP_H0[6])});
    expect_value("debug word 10 of Q1", model.qpp_debug_read(26), 32'd0);
    expect_value("debug BASE of Q0", model.qpp_debug_read(0), 32'd0);
    model.qpp_debug_write(4, 32'hFFFF_FFFF);
    expect_value("debug write P[5:4] of Q0", {model.qpp_p[0][5], model.qpp_p[0][4]},
                 {13'h1FFF, 13'h1FFF});
    model.qpp_debug_write(15, 32'hFFFF_FFFF);
    model.qpp_debug_write(1, 32'hFFFF_FFFF);
    expect_value("debug write E and K of Q0, reserved bits", model.qpp_debug_read(1),
                 32'h1FFF_1FFF);
    expect_value("debug write leaves Q1", model.qpp_debug_read(17),
                 {3'd0, 13'd672, 3'd0, 13'd1008});
    model.core_reset();
    expect_value("core reset clears the engines",
                 {model.qpp_debug_read(17), model.qpp_debug_read(4)}, 64'd0);
  endtask

  // --------------------------------------------------------------------------
  // Random programs through the model alone
  // --------------------------------------------------------------------------
  // Gathers read the window areas, which lie outside the data area that the
  // generator writes. Every other load must still find a written byte.
  function automatic void fill_windows(cas_gen gen, cas_isa_model model);
    logic [31:0] starts[$];
    logic [31:0] sizes[$];
    gen.qpp_areas(starts, sizes);
    foreach (starts[index]) begin
      for (logic [31:0] addr = starts[index]; addr < starts[index] + sizes[index]; addr += 4)
      model.set_dtcm_word(addr, addr);
    end
  endfunction

  // Every planned trap of a program is taken, and of the faults placed in
  // branch shadows only those whose branch fell through
  function automatic void expect_traps(string what, int traps, cas_gen gen);
    checks++;
    if (traps < gen.planned_traps || traps > gen.planned_traps + gen.shadow_traps) begin
      errors++;
      $display("[ERROR] %s: %0d traps taken, %0d planned and %0d in branch shadows", what, traps,
               gen.planned_traps, gen.shadow_traps);
    end
  endfunction

  task automatic check_random();
    cas_gen gen;
    int causes[int];
    int total = 0;
    int loop_backs = 0;
    int planned = 0;
    int shadowed = 0;
    int seen = 0;
    int wanted[$] = '{1, 4, 5, 6, 7, 8, 9};
    for (int seed = 1; seed <= RANDOM_PROGRAMS; seed++) begin
      cas_prog prog;
      cas_commit rec;
      int traps = 0;
      gen   = new(seed, 1);
      prog  = gen.program_random(60);
      model = new(1);
      model.load_program(prog);
      fill_windows(gen, model);
      gen.init_dtcm(model);
      while (model.pc != prog.addr_of(
          "end"
      ) && !model.stopped && model.bundles < 5000) begin
        rec = model.step();
        if (rec.trap) begin
          traps++;
          causes[int'(rec.cause)] = causes.exists(int'(rec.cause)) ? causes[int'(rec.cause)] + 1 :
              1;
        end
        if (rec.loop_back) loop_backs++;
      end
      total += model.bundles;
      planned += gen.planned_traps;
      shadowed += gen.shadow_traps;
      expect_traps($sformatf("random program %0d", seed), traps, gen);
      checks++;
      if (model.pc != prog.addr_of("end") || model.warnings.size() != 0) begin
        errors++;
        $display("[ERROR] random program %0d: pc %08h after %0d bundles, %0d warnings", seed,
                 model.pc, model.bundles, model.warnings.size());
        if (model.warnings.size() != 0) $display("  %s", model.warnings[0]);
      end
    end
    foreach (causes[cause]) seen += causes[cause];
    $display("random programs: %0d bundles, %0d loop-backs, %0d traps, %0d planned, %0d in shadows",
             total, loop_backs, seen, planned, shadowed);
    foreach (wanted[index]) begin
      checks++;
      if (!causes.exists(wanted[index])) begin
        errors++;
        $display("[ERROR] random programs raised no trap of cause %0d", wanted[index]);
      end else begin
        $display("  cause %0d: %0d traps", wanted[index], causes[wanted[index]]);
      end
    end
  endtask

  // Random programs with VFFT4 in both builds
  task automatic check_random_fft();
    int planned = 0;
    int traps = 0;
    int committed = 0;
    int clamped = 0;
    for (int seed = 1; seed <= RANDOM_PROGRAMS / 2; seed++) begin
      cas_gen    gen = new(1000 + seed, seed % 2);
      cas_prog   prog;
      cas_commit rec;
      int        taken = 0;
      gen.fft_share      = 30;
      gen.fft_edge_share = 8;
      prog               = gen.program_random(60);
      model              = new(seed % 2);
      model.load_program(prog);
      fill_windows(gen, model);
      gen.init_dtcm(model);
      while (model.pc != prog.addr_of("end") && !model.stopped && model.bundles < 5000) begin
        rec = model.step();
        if (rec.trap) taken++;
        if (rec.commit && rec.fft) committed++;
        if (rec.commit && rec.fft && rec.fft_clamp != 0) clamped++;
      end
      planned += gen.planned_traps;
      traps += taken;
      expect_traps($sformatf("random VFFT4 program %0d", seed), taken, gen);
      checks++;
      if (model.pc != prog.addr_of("end") || model.warnings.size() != 0) begin
        errors++;
        $display("[ERROR] random VFFT4 program %0d: pc %08h after %0d bundles", seed, model.pc,
                 model.bundles);
      end
    end
    $display("random VFFT4 programs: %0d VFFT4 committed, %0d clamping, %0d traps, %0d planned",
             committed, clamped, traps, planned);
    checks++;
    if (committed < 100 || clamped == 0) begin
      errors++;
      $display("[ERROR] random VFFT4 programs: too few VFFT4 or none clamping");
    end
  endtask

  // Random programs with QPP blocks and VEXTR in V0, with and without the MPU
  task automatic check_random_qpp();
    int planned = 0;
    int traps = 0;
    int accesses = 0;
    int no_lane = 0;
    int e_nonzero = 0;
    int h_varies = 0;
    int vextr = 0;
    int shadowed = 0;
    int skipped[3] = '{0, 0, 0};
    int looped = 0;
    int nested = 0;
    int checks_seen[int];
    for (int seed = 1; seed <= RANDOM_PROGRAMS / 2; seed++) begin
      bit build_m = seed % 2;
      cas_gen    gen = new(2000 + seed, build_m);
      cas_prog   prog;
      cas_commit rec;
      int        taken = 0;
      gen.qpp_share      = 30;
      gen.vextr_v0_share = 10;
      gen.mpu_random     = (seed % 4) >= 2;
      prog               = gen.program_random(200);
      model              = new(build_m);
      model.load_program(prog);
      fill_windows(gen, model);
      gen.init_dtcm(model);
      while (model.pc != prog.addr_of("end") && !model.stopped && model.bundles < 20000) begin
        rec = model.step();
        if (rec.trap) taken++;
        if (rec.commit && rec.qpp_access) accesses++;
        if (rec.commit && rec.qpp_no_lane) no_lane++;
        if (rec.commit && rec.qpp_access && rec.qpp_e_nonzero) e_nonzero++;
        if (rec.commit && rec.qpp_access && rec.qpp_h_varies) h_varies++;
        if (rec.commit && rec.vextr_v0) vextr++;
        foreach (skipped[kind]) if (rec.qpp_skipped[kind]) skipped[kind]++;
        if (rec.commit && rec.qpp_access && rec.loop_depth > 0) looped++;
        if (rec.commit && rec.qpp_access && rec.loop_depth > 1) nested++;
        if (rec.trap && rec.qpp_check != 0)
          checks_seen[rec.qpp_check] = checks_seen.exists(rec.qpp_check) ?
              checks_seen[rec.qpp_check] + 1 : 1;
      end
      planned += gen.planned_traps;
      shadowed += gen.shadow_traps;
      traps += taken;
      expect_traps($sformatf("random QPP program %0d", seed), taken, gen);
      checks++;
      if (model.pc != prog.addr_of("end") || model.warnings.size() != 0) begin
        errors++;
        $display("[ERROR] random QPP program %0d: pc %08h after %0d bundles, %0d warnings", seed,
                 model.pc, model.bundles, model.warnings.size());
        if (model.warnings.size() != 0) $display("  %s", model.warnings[0]);
      end
    end
    $display("random QPP programs: %0d accesses committed, %0d with no lane, %0d at E not 0",
             accesses, no_lane, e_nonzero);
    $display("  %0d with lane-varying H, %0d VEXTR in V0, %0d traps, %0d planned, %0d in shadows",
             h_varies, vextr, traps, planned, shadowed);
    $display("  taken branches over an access %0d, a setup %0d, a readback %0d", skipped[0],
             skipped[1], skipped[2]);
    $display("  accesses in a loop body %0d, in two nested bodies %0d", looped, nested);
    for (int check = 1; check <= 5; check++) begin
      checks++;
      if (!checks_seen.exists(check)) begin
        errors++;
        $display("[ERROR] random QPP programs: no fault of check %0d", check);
      end else begin
        $display("  check %0d: %0d faults", check, checks_seen[check]);
      end
    end
    checks++;
    if (accesses < 100 || no_lane == 0 || e_nonzero == 0 || h_varies == 0 || vextr == 0) begin
      errors++;
      $display("[ERROR] random QPP programs: a kind of access or VEXTR in V0 is missing");
    end
    checks++;
    if (skipped[0] == 0 || skipped[1] == 0 || skipped[2] == 0 || looped == 0 || nested == 0 ||
        traps == planned) begin
      errors++;
      $display({"[ERROR] random QPP programs: no QPP syllable of a kind skipped, no access in a ",
                "loop, or no fault taken in a branch shadow"});
    end
  endtask

  initial begin
    check_trellis();
    check_scalar();
    check_addressing();
    check_mac();
    check_pack();
    check_turbo();
    check_viterbi();
    check_fft();
    check_loops();
    check_traps();
    check_irq();
    check_random();
    check_random_fft();
    check_qpp_sequence(1);
    check_qpp_sequence(0);
    check_qpp_checks();
    check_qpp_bundles();
    check_qpp_debug();
    check_random_qpp();
    $display("model self-test: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    $finish;
  end
endmodule

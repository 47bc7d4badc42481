// ============================================================================
// cas_decode_tb_gen_pkg.sv : random bundle programs for the decode bench
// ============================================================================
package cas_decode_tb_gen_pkg;
  import cas_pkg::*;
  import cas_decode_tb_pkg::*;

  class prog_gen;
    int unsigned        addr;
    int unsigned        end_pc;
    // knobs, in percent
    int                 p_ls            = 40;
    int                 p_vec           = 40;
    int                 p_branch        = 10;
    int                 p_loop          = 8;
    int                 p_fault         = 6;
    int                 p_mul           = 15;
    int                 p_wfi           = 0;
    int                 p_vacs          = 0;
    int                 p_fft           = 0;
    int                 p_qpp           = 0;
    bit                 use_mem         = 1;
    bit                 use_vec         = 1;
    int                 unit_count      = 60;
    int                 fault_kind      = -1;
    int                 mbz_format      = 0;
    bit                 user_mode       = 0;
    bit                 build_n         = 0;
    bit                 irq_handler     = 0;

    logic        [31:0] bundle_syl [$];
    logic        [31:0] s_used;
    logic        [31:0] v_used;
    logic        [ 7:0] p_used;

    function automatic int rnd(int lo, int hi);
      return $urandom_range(hi, lo);
    endfunction

    function automatic bit chance(int percent);
      return rnd(0, 99) < percent;
    endfunction

    // ------------------------------------------------------------------------
    // Layout
    // ------------------------------------------------------------------------
    function automatic void emit(logic [31:0] syls[$]);
      for (int i = 0; i < syls.size(); i++) begin
        logic [31:0] s;
        s = syls[i];
        s[31] = (i == syls.size() - 1);
        imem[addr[31:2]] = s;
        addr += 4;
      end
    endfunction

    function automatic void shuffle_emit(logic [31:0] syls[$]);
      syls.shuffle();
      emit(syls);
    endfunction

    function automatic int scalar_dest();
      int rd;
      do rd = rnd(1, 22); while (s_used[rd]);
      return rd;
    endfunction

    function automatic int any_src();
      return chance(70) ? rnd(1, 8) : rnd(0, 26);
    endfunction

    // ------------------------------------------------------------------------
    // Random syllables, no control flow
    // ------------------------------------------------------------------------
    function automatic logic [31:0] scalar_syllable();
      int kind;
      int rd;
      logic [5:0] op;
      logic [5:0] alu[] = '{
          S_ADD,
          S_SUB,
          S_AND,
          S_OR,
          S_XOR,
          S_SLL,
          S_SRL,
          S_SRA,
          S_SLT,
          S_SLTU,
          S_MIN,
          S_MAX,
          S_ADDS,
          S_SUBS,
          S_ADDH2S,
          S_ADDPK,
          S_ADDM
      };
      logic [5:0] imm[] = '{S_ADDI, S_ANDI, S_ORI, S_XORI, S_SLTI};
      logic [5:0] pop[] = '{S_PAND, S_POR, S_PXOR, S_PANDN};
      kind = rnd(0, 99);
      rd   = scalar_dest();
      if (kind < p_mul) begin
        op = (rnd(0, 2) == 0) ? S_MUL : ((rnd(0, 1) == 0) ? S_MULH : S_MULHU);
        s_used[rd] = 1;
        return enc_r(op, rd, any_src(), any_src());
      end
      if (kind < 45) begin
        s_used[rd] = 1;
        return enc_r(alu[rnd(0, alu.size()-1)], rd, any_src(), any_src());
      end
      if (kind < 60) begin
        s_used[rd] = 1;
        return enc_i(imm[rnd(0, imm.size()-1)], rd, any_src(), rnd(0, 4095));
      end
      if (kind < 66) begin
        s_used[rd] = 1;
        op = (rnd(0, 2) == 0) ? S_SLLI : ((rnd(0, 1) == 0) ? S_SRLI : S_SRAI);
        return enc_i(op, rd, any_src(), rnd(0, 31));
      end
      if (kind < 72) begin
        s_used[rd] = 1;
        return enc_u(S_MOVI, rd, rnd(0, 131071));
      end
      if (kind < 76) begin
        s_used[rd] = 1;
        return enc_u(S_MOVHI, rd, rnd(0, 65535));
      end
      if (kind < 80) begin
        s_used[rd] = 1;
        return {1'b0, 3'(CLS_S), S_CSRR, 5'(rd), 5'd0, 12'd0};
      end
      if (kind < 83) return {1'b0, 3'(CLS_S), S_CSRW, 5'd0, 5'(any_src()), 12'd0};
      if (kind < 92) begin
        int pd;
        pd = rnd(0, 7);
        if (p_used[pd]) return '0;
        p_used[pd] = 1;
        if (rnd(0, 3) == 0) return {1'b0, 3'(CLS_S), S_PMOV, 2'd0, 3'(pd), 5'(any_src()), 12'd0};
        return enc_p(pop[rnd(0, pop.size()-1)], pd, rnd(0, 7), rnd(0, 7));
      end
      if (kind < 97) begin
        s_used[rd] = 1;
        return {1'b0, 3'(CLS_S), S_PGET, 5'(rd), 2'd0, 3'(rnd(0, 7)), 12'd0};
      end
      return '0;
    endfunction

    function automatic logic [31:0] vector_syllable(bit v1);
      syl_class_e cls;
      int         pick;
      int         vd;
      cls = v1 ? CLS_V1 : CLS_V0;
      // VVACS writes a pair and one of r16 to r22
      if (!v1 && p_vacs > 0 && chance(p_vacs)) begin
        int f4;
        f4 = rnd(0, 6);
        do vd = 2 * rnd(0, 7); while (v_used[vd] || v_used[vd+1]);
        if (s_used[16+f4]) return '0;
        v_used[vd]   = 1;
        v_used[vd+1] = 1;
        s_used[16+f4] = 1;
        return enc_v(cls, V0_VACS, vd, rnd(0, 11), any_src(), f4, rnd(0, 3));
      end
      // VFFT4 on even pairs, its destination free to overlap its sources
      if (!v1 && p_fft > 0 && chance(p_fft)) begin
        do vd = 2 * rnd(0, 7); while (v_used[vd] || v_used[vd+1]);
        v_used[vd]   = 1;
        v_used[vd+1] = 1;
        return enc_fft4(vd, 2 * rnd(0, 7), 2 * rnd(0, 7), rnd(0, 15), rnd(0, 7));
      end
      // VEXTR in V0 joins the mix with the QPP syllables
      if (!v1 && p_qpp > 0 && chance(20)) begin
        int rd;
        rd = scalar_dest();
        s_used[rd] = 1;
        return enc_v(cls, V0_EXTR, rd, rnd(0, 15), 0, rnd(0, 7), rnd(0, 7));
      end
      pick = rnd(0, 9);
      case (pick)
        0, 1, 2, 3: begin
          logic [5:0] ops[] = '{V_ADD, V_SUB, V_ADDS, V_SEL};
          do vd = rnd(0, 15); while (v_used[vd]);
          v_used[vd] = 1;
          return enc_v(cls, ops[rnd(0, 3)], vd, rnd(0, 15), rnd(0, 15), 0, rnd(0, 7));
        end
        4: begin
          do vd = rnd(0, 15); while (v_used[vd]);
          v_used[vd] = 1;
          return enc_v(cls, V_MOV, vd, rnd(0, 15), 0, 0, rnd(0, 7));
        end
        5: begin
          do vd = rnd(0, 15); while (v_used[vd]);
          v_used[vd] = 1;
          return enc_v(cls, V_BCAST, vd, any_src(), 0, 0, rnd(0, 7));
        end
        6: begin
          int pd;
          pd = rnd(0, 7);
          if (p_used[pd]) return '0;
          p_used[pd] = 1;
          return enc_v(cls, V_CMPEQ, pd, rnd(0, 15), rnd(0, 15), 0, rnd(0, 7));
        end
        7: begin
          int rd;
          rd = scalar_dest();
          s_used[rd] = 1;
          return enc_v(cls, V_RADD, rd, rnd(0, 15), 0, 0, rnd(0, 7));
        end
        default: begin
          if (!v1) begin
            do vd = 2 * rnd(0, 7); while (v_used[vd] || v_used[vd+1]);
            v_used[vd]   = 1;
            v_used[vd+1] = 1;
            return enc_v(cls, 6'h20, vd, rnd(0, 15), rnd(0, 15), 0, rnd(0, 7));
          end else begin
            int rd;
            rd = scalar_dest();
            s_used[rd] = 1;
            return enc_v(cls, 6'h26, rd, rnd(0, 15), 0, rnd(0, 7), rnd(0, 7));
          end
        end
      endcase
    endfunction

    // Pointers stay 16-byte aligned, so every access size is aligned
    function automatic logic [31:0] ls_syllable(int slot);
      int         kind;
      int         rb;
      int         rt;
      int         mode;
      int         pred;
      logic [5:0] op;
      rb   = slot ? R_PTR1 : R_PTR0;
      kind = rnd(0, 5);
      pred = 0;
      case (kind)
        0: op = LS_LW;
        1: op = LS_SW;
        2: op = LS_LD;
        3: op = LS_SD;
        4: op = LS_VLD;
        default: op = LS_VST;
      endcase
      case (op)
        LS_LW: mode = (rnd(0, 1) == 0) ? 0 : ((rnd(0, 1) == 0) ? 4 : 124);
        LS_SW: mode = (rnd(0, 1) == 0) ? 0 : ((rnd(0, 1) == 0) ? 4 : 124);
        LS_LD, LS_SD: mode = (rnd(0, 1) == 0) ? 0 : ((rnd(0, 1) == 0) ? 2 : 126);
        default: mode = (rnd(0, 1) == 0) ? 0 : ((rnd(0, 1) == 0) ? 1 : 127);
      endcase
      if (op == LS_LW || op == LS_LD) begin
        do begin
          rt = (op == LS_LD) ? 2 * rnd(1, 10) : scalar_dest();
        end while (s_used[rt] || (op == LS_LD && s_used[rt+1]));
        s_used[rt] = 1;
        if (op == LS_LD) s_used[rt+1] = 1;
      end else if (op == LS_VLD) begin
        do rt = rnd(0, 15); while (v_used[rt]);
        v_used[rt] = 1;
        pred = rnd(0, 7);
      end else if (op == LS_VST) begin
        rt   = rnd(0, 15);
        pred = rnd(0, 7);
      end else begin
        rt = (op == LS_SD) ? 2 * rnd(0, 11) : any_src();
      end
      // A REG-mode access uses r23, which holds 16
      if (op != LS_SD && rnd(0, 3) == 0) return enc_m(op, rt, rb, 1, R_FREE << 2, pred);
      return enc_m(op, rt, rb, 0, mode, pred);
    endfunction

    function automatic void plain_bundle(bit allow_ls = 1);
      logic [31:0] syls[$];
      logic [31:0] s;
      s_used = '0;
      v_used = '0;
      p_used = '0;
      s_used[R_PTR0] = 1;
      s_used[R_PTR1] = 1;
      if (chance(85)) begin
        s = scalar_syllable();
        syls.push_back(s);
      end
      if (use_vec && chance(p_vec)) begin
        s = vector_syllable(0);
        if (s != 0) syls.push_back(s);
      end
      if (use_vec && chance(p_vec)) begin
        s = vector_syllable(1);
        if (s != 0) syls.push_back(s);
      end
      if (use_mem && allow_ls && chance(p_ls)) syls.push_back(ls_syllable(0));
      if (use_mem && allow_ls && chance(p_ls / 2)) syls.push_back(ls_syllable(1));
      if (syls.size() == 0) syls.push_back('0);
      shuffle_emit(syls);
    endfunction

    // ------------------------------------------------------------------------
    // Control flow units
    // ------------------------------------------------------------------------
    function automatic void branch_unit();
      int unsigned       at;
      int                skip;
      int                kind;
      logic        [5:0] op;
      skip = rnd(0, 3);
      kind = rnd(0, 5);
      at   = addr;
      if (kind == 5) begin
        emit('{'0});
      end else begin
        emit('{'0});
      end
      for (int i = 0; i < skip; i++) plain_bundle();
      // patch the control syllable now that the target is known
      case (kind)
        0, 1, 2: begin
          op = 6'(6'h28 + rnd(0, 5)) | (rnd(0, 1) ? 6'h10 : 6'h00);
          imem[at[31:2]] = enc_b(op, rnd(1, 8), rnd(0, 8), int'(addr - at) / 4) | 32'h8000_0000;
        end
        3: imem[at[31:2]] = enc_j(rnd(0, 1) ? S_J : S_CALL, int'(addr - at) / 4) | 32'h8000_0000;
        default: begin
          // JR through r28, loaded one bundle ahead
          int unsigned target;
          target = addr + 4;
          imem[at[31:2]] = enc_u(S_MOVI, R_JUMP, int'(target)) | 32'h8000_0000;
          emit('{{1'b0, 3'(CLS_S), (rnd(0, 1) ? S_JR : S_CALLR), 5'd0, 5'(R_JUMP), 12'd0}});
        end
      endcase
    endfunction

    function automatic void loop_unit();
      int          loop;
      bit          elem;
      int          count;
      int          body;
      int unsigned at;
      int          counts    [] = '{0, 1, 2, 3, 5, 8, 13, 17};
      bit          reg_count;
      loop      = rnd(0, 1);
      elem      = rnd(0, 1);
      count     = elem ? counts[rnd(0, 7)] : rnd(0, 4);
      body      = rnd(1, 4);
      reg_count = rnd(0, 1);
      if (reg_count) emit('{enc_u(S_MOVI, R_JUMP, count)});
      at = addr;
      emit('{'0});
      for (int i = 0; i < body; i++) plain_bundle();
      if (reg_count)
        imem[at[31:2]] = enc_lr(loop, elem, R_JUMP, int'(addr - at) / 4) | 32'h8000_0000;
      else imem[at[31:2]] = enc_li(loop, elem, count, int'(addr - at) / 4) | 32'h8000_0000;
    endfunction

    // ------------------------------------------------------------------------
    // Scalar syllables with a must-be-zero field set
    // ------------------------------------------------------------------------
    // Formats are taken in turn so that a short run reaches all of them. The
    // other fields are legal, so the set field alone makes the bundle illegal.
    localparam int MBZ_FORMATS = 14;

    function automatic logic [31:0] mbz_bits(logic [31:0] field_mask);
      logic [31:0] bits;
      do bits = $urandom() & field_mask; while (bits == '0);
      return bits;
    endfunction

    function automatic logic [31:0] mbz_syllable();
      logic [5:0] alu[] = '{S_ADD, S_SUB, S_XOR, S_SRA, S_SLTU, S_ADDS, S_ADDPK, S_ADDM, S_MUL};
      logic [5:0] shift[] = '{S_SLLI, S_SRLI, S_SRAI};
      logic [5:0] pop[] = '{S_PAND, S_POR, S_PXOR, S_PANDN};
      logic [31:0] fields[$];
      logic [31:0] s;
      int rd;
      rd = rnd(9, 22);
      case (mbz_format)
        0: begin
          s = enc_r(S_NOP, 0, 0, 0);
          fields = '{32'h003F_FFFF};
        end
        1: begin
          s = enc_r(alu[rnd(0, alu.size()-1)], rd, any_src(), any_src());
          fields = '{32'h0000_007F};
        end
        2: begin
          s = enc_i(shift[rnd(0, 2)], rd, any_src(), rnd(0, 31));
          fields = '{32'h0000_0FE0};
        end
        3: begin
          s = enc_u(S_MOVHI, rd, rnd(0, 65535));
          fields = '{32'h0001_0000};
        end
        4, 5: begin
          s = enc_r((mbz_format == 4) ? S_JR : S_CALLR, 0, R_JUMP, 0);
          fields = '{32'h003E_0000, 32'h0000_0F80, 32'h0000_007F};
        end
        6: begin
          s = {1'b0, 3'(CLS_S), S_RETT, 22'd0};
          fields = '{32'h003F_FFFF};
        end
        7: begin
          s = {1'b0, 3'(CLS_S), S_TRAP, 10'd0, 12'(rnd(0, 4095))};
          fields = '{32'h003E_0000, 32'h0001_F000};
        end
        8: begin
          s = enc_lr(rnd(0, 1), 1'(rnd(0, 1)), R_JUMP, rnd(2, 1023));
          fields = '{32'h000E_0000, 32'h0000_0C00};
        end
        9: begin
          s = {1'b0, 3'(CLS_S), S_CSRR, 5'(rd), 5'd0, 12'(rnd(0, 1))};
          fields = '{32'h0001_F000};
        end
        10: begin
          s = {1'b0, 3'(CLS_S), S_CSRW, 5'd0, 5'(any_src()), 12'd0};
          fields = '{32'h003E_0000};
        end
        11: begin
          s = enc_p(pop[rnd(0, 3)], rnd(0, 7), rnd(0, 7), rnd(0, 7));
          fields = '{32'h0030_0000, 32'h0001_8000, 32'h0000_0C00, 32'h0000_007F};
        end
        12: begin
          s = {1'b0, 3'(CLS_S), S_PMOV, 2'd0, 3'(rnd(0, 7)), 5'(any_src()), 12'd0};
          fields = '{32'h0030_0000, 32'h0000_0C00, 32'h0000_0380, 32'h0000_007F};
        end
        default: begin
          s = {1'b0, 3'(CLS_S), S_PGET, 5'(rd), 2'd0, 3'(rnd(0, 7)), 12'd0};
          fields = '{32'h0001_8000, 32'h0000_0C00, 32'h0000_0380, 32'h0000_007F};
        end
      endcase
      mbz_format = (mbz_format + 1) % MBZ_FORMATS;

      // Usually one field, sometimes all of them at once
      if (rnd(0, 3) == 0) begin
        logic [31:0] all;
        all = '0;
        foreach (fields[f]) all |= fields[f];
        return s | mbz_bits(all);
      end
      return s | mbz_bits(fields[rnd(0, fields.size()-1)]);
    endfunction

    // A QPP syllable with one must-be-zero field set, or the odd pair of QGETB
    function automatic logic [31:0] qpp_mbz_syllable();
      logic [5:0] ops[] = '{LS_VLDQ, LS_VSTQ, LS_QSETB, LS_QSETP, LS_QSETH, LS_QGETB, LS_QGETP,
                            LS_QGETH};
      logic [5:0] op;
      logic [31:0] fields[$];
      logic [31:0] s;
      op = ops[rnd(0, ops.size()-1)];
      case (op)
        LS_VLDQ, LS_VSTQ: begin
          s = enc_q(op, rnd(0, 31), 0, 0, rnd(0, 1), rnd(0, 7));
          fields = '{32'h0001_F000, 32'h0000_0F80, 32'h0000_0038};
        end
        LS_QSETB: begin
          s = enc_q(op, 0, rnd(1, 31), rnd(1, 31), rnd(0, 1), 0);
          fields = '{32'h003E_0000, 32'h0000_0007, 32'h0000_0038};
        end
        LS_QGETB: begin
          s = enc_q(op, 2 * rnd(0, 15), 0, 0, rnd(0, 1), 0);
          fields = '{32'h0002_0000, 32'h0001_F000, 32'h0000_0F80, 32'h0000_0007, 32'h0000_0038};
        end
        default: begin
          s = enc_q(op, rnd(0, 31), 0, 0, rnd(0, 1), 0);
          fields = '{32'h0001_F000, 32'h0000_0F80, 32'h0000_0007, 32'h0000_0038};
        end
      endcase
      return s | mbz_bits(fields[rnd(0, fields.size()-1)]);
    endfunction

    // WFI alone or with a vector syllable that commits with it
    function automatic void wfi_unit();
      logic [31:0] wfi;
      wfi = enc_r(S_WFI, 0, 0, 0);
      if (chance(50)) emit('{wfi});
      else shuffle_emit('{wfi, enc_v(CLS_V0, V_ADD, rnd(20, 25), rnd(1, 8), rnd(1, 8), 0, 0)});
    endfunction

    // Every fault is preceded by the address where the handler resumes
    function automatic void fault_unit();
      int                 kind;
      int unsigned        cont;
      logic        [31:0] syls [$];
      kind = (fault_kind >= 0) ? fault_kind : rnd(0, 16);
      if (fault_kind < 0 && user_mode && rnd(0, 3) == 0) kind = rnd(17, 18);
      if (fault_kind < 0 && build_n && rnd(0, 3) == 0) kind = rnd(19, 20);
      case (kind)
        0: syls = '{enc_r(S_ADD, 1, 2, 3), enc_r(S_SUB, 4, 5, 6)};
        1: syls = '{32'h5000_0000};
        2: syls = '{enc_r(S_NOP, 0, 0, 1)};
        3: syls = '{enc_r(S_ADD, 5, 1, 2), enc_v(CLS_V0, V_RADD, 5, 1, 0, 0, 0)};
        4: syls = '{enc_m(LS_LD, 3, R_PTR0, 0, 0, 0)};
        5: syls = '{enc_li(0, 0, 3, 1)};
        6: syls = '{{1'b0, 3'(CLS_S), S_CSRW, 5'd0, 5'd1, 12'd1}};
        7: syls = '{enc_m(LS_LW, R_PTR0, R_PTR0, 0, 0, 0)};
        8: syls = '{enc_m(LS_SD, 2, R_PTR0, 1, R_FREE << 2, 0)};
        9: syls = '{enc_v(CLS_V0, 6'h3F, 1, 2, 3, 0, 0)};
        10:
        syls = '{
            enc_m(LS_LW, 1, R_PTR0, 0, 0, 0),
            enc_m(LS_LW, 2, R_PTR1, 0, 0, 0),
            enc_m(LS_SW, 3, R_JUMP, 0, 0, 0)
        };
        11: syls = '{enc_v(CLS_V0, 6'h20, 3, 1, 2, 0, 0)};
        12: syls = '{{1'b0, 3'(CLS_S), S_TRAP, 10'd0, 12'(rnd(0, 4095))}};
        17: syls = '{{1'b0, 3'(CLS_S), S_RETT, 22'd0}};
        18: syls = '{enc_m(LS_SW, R_CONT, R_EPCA, 0, 0, 0)};
        19: syls = '{enc_v(CLS_V0, V0_EXT, 1, 2, 3, 4, 5)};
        20: syls = '{enc_v(CLS_V1, V1_ACSF, 1, 2, 3, 0, 0)};
        21: syls = '{mbz_syllable()};
        22: syls = '{qpp_mbz_syllable()};
        13: begin
          emit('{enc_u(S_MOVI, R_JUMP, 16'h0102)});
          syls = '{enc_m(LS_LW, 7, R_JUMP, 0, 0, 0)};
        end
        14: begin
          emit('{enc_u(S_MOVI, R_JUMP, 16'h2000)});
          syls = '{enc_m(rnd(0, 1) ? LS_LW : LS_SW, 7, R_JUMP, 0, 0, 0), enc_r(S_ADD, 9, 1, 2)};
        end
        15: begin
          // no stop bit in five syllables
          cont = addr + 4 + 20;
          emit('{enc_u(S_MOVI, R_CONT, int'(cont))});
          for (int i = 0; i < 5; i++) imem[(addr>>2)+i] = enc_r(S_NOP, 0, 0, 0);
          addr += 20;
          return;
        end
        default: begin
          // fetch fault past the end of the code
          emit('{enc_u(S_MOVI, R_CONT, int'(addr + 8))});
          emit('{enc_j(S_J, int'(CODE_LIMIT + 32'h40 - addr) / 4)});
          return;
        end
      endcase
      cont = addr + 4 + 4 * syls.size();
      emit('{enc_u(S_MOVI, R_CONT, int'(cont))});
      shuffle_emit(syls);
    endfunction

    // ------------------------------------------------------------------------
    // VVACS program with issue distances
    // ------------------------------------------------------------------------
    // Each entry names a producer bundle, a consumer bundle and the issue distance in cycles
    // that the result latencies of the ISA give, with fetch never empty.
    int unsigned        gap_from   [$];
    int unsigned        gap_to     [$];
    int                 gap_cycles [$];
    string              gap_name   [$];

    function automatic logic [31:0] enc_vacs(int vd, int va, int vb, int f4, int group);
      return enc_v(CLS_V0, V0_VACS, vd, va, vb, f4, group);
    endfunction

    function automatic void pair_case(string name, logic [31:0] producer[$],
                                      logic [31:0] consumer[$], int cycles);
      gap_name.push_back(name);
      gap_from.push_back(addr);
      emit(producer);
      gap_to.push_back(addr);
      emit(consumer);
      gap_cycles.push_back(cycles);
    endfunction

    function automatic void illegal_case(logic [31:0] syls[$]);
      emit('{enc_u(S_MOVI, R_CONT, int'(addr + 4 + 4 * syls.size()))});
      emit(syls);
    endfunction

    function automatic void vvacs_program();
      int unsigned step_start;

      // Soft bits in r1 to r8, metrics in v0 to v23
      for (int i = 1; i <= 8; i++) begin
        emit('{enc_u(S_MOVI, i, rnd(0, 65535))});
        emit('{enc_u(S_MOVHI, i, rnd(0, 65535))});
      end
      fill_vectors();

      // Sources of a VVACS, the implied va + 4 included
      pair_case("upper from V1 ALU", '{enc_v(CLS_V1, V_ADD, 6, 20, 21, 0, 0)},
                '{enc_vacs(10, 2, 1, 0, 0)}, 2);
      pair_case("lower from V0 ALU", '{enc_v(CLS_V0, V_SUB, 3, 22, 23, 0, 0)},
                '{enc_vacs(12, 3, 1, 1, 1)}, 2);
      pair_case("upper from VLD", '{enc_m(LS_VLD, 8, R_PTR0, 0, 0, 0)},
                '{enc_vacs(14, 4, 2, 2, 2)}, 4);
      pair_case("soft bits from ALU", '{enc_r(S_ADD, 3, 4, 5)}, '{enc_vacs(16, 5, 3, 3, 3)}, 1);
      pair_case("soft bits from MUL", '{enc_r(S_MUL, 4, 5, 6)}, '{enc_vacs(10, 2, 4, 4, 0)}, 2);
      pair_case("soft bits from VRADD", '{enc_v(CLS_V1, V_RADD, 5, 7, 0, 0, 0)},
                '{enc_vacs(12, 3, 5, 5, 1)}, 2);

      // Fields that are not register reads
      pair_case("vb field names no vector", '{enc_v(CLS_V1, V_ADD, 6, 20, 21, 0, 0)},
                '{enc_vacs(14, 4, 6, 6, 2)}, 1);
      pair_case("group field reads no predicate", '{enc_v(CLS_V1, V_CMPEQ, 1, 20, 21, 0, 0)},
                '{enc_vacs(16, 5, 7, 0, 1)}, 1);
      pair_case("vd field is not read", '{enc_v(CLS_V1, V_ADD, 18, 20, 21, 0, 0)},
                '{enc_vacs(18, 11, 7, 1, 3)}, 1);
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Two kernel steps from bank v2 to v9 into bank v10 to v17 and back, one VVACS a cycle
      step_start = addr;
      emit('{enc_vacs(10, 2, 1, 0, 0)});
      gap_name.push_back("kernel step");
      gap_from.push_back(step_start);
      for (int k = 1; k < 4; k++) emit('{enc_vacs(10 + 2 * k, 2 + k, 1, k, k)});
      for (int k = 0; k < 4; k++) emit('{enc_vacs(2 + 2 * k, 10 + k, 2, 4 + k, k)});
      gap_to.push_back(addr - 4);
      gap_cycles.push_back(7);
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Readers of the three destinations
      pair_case("reader of vd + 1", '{enc_vacs(18, 12, 2, 1, 2)},
                '{enc_v(CLS_V1, V_ADD, 20, 19, 19, 0, 0)}, 2);
      pair_case("reader of vd", '{enc_vacs(18, 13, 3, 2, 3)},
                '{enc_v(CLS_V0, V_SUB, 21, 18, 2, 0, 0)}, 2);
      pair_case("reader of r16 + f4", '{enc_vacs(20, 2, 4, 3, 0)}, '{enc_r(S_ADD, 9, 19, 0)}, 2);
      pair_case("store of r16 + f4", '{enc_vacs(22, 3, 5, 4, 1)},
                '{enc_m(LS_SW, 20, R_PTR0, 0, 2, 0)}, 2);
      pair_case("VVACS after VVACS on va + 4", '{enc_vacs(6, 12, 6, 5, 2)},
                '{enc_vacs(20, 3, 6, 6, 3)}, 2);
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Bundle rule 4 and the illegal forms
      illegal_case('{enc_vacs(10, 2, 1, 1, 0), enc_i(S_ADDI, 17, 1, 1)});
      illegal_case('{enc_vacs(10, 2, 1, 1, 0), enc_m(LS_VLD, 11, R_PTR0, 0, 0, 0)});
      illegal_case('{enc_vacs(10, 2, 1, 1, 0), enc_v(CLS_V1, V_ADD, 10, 3, 4, 0, 0)});
      illegal_case('{enc_vacs(11, 2, 1, 1, 0)});
      illegal_case('{enc_vacs(10, 28, 1, 1, 0)});
      illegal_case('{enc_vacs(10, 2, 1, 1, 4)});
      emit('{enc_vacs(10, 27, 1, 2, 3), enc_i(S_ADDI, 17, 1, 1)});
    endfunction

    // ------------------------------------------------------------------------
    // VFFT4 program with issue distances
    // ------------------------------------------------------------------------
    function automatic logic [31:0] enc_fft4(int vd, int va, int vb, int f4, int pred);
      return enc_v(CLS_V0, V0_FFT4, vd, va, vb, f4, pred);
    endfunction

    // v0 to v23 loaded from 0x0400 and offset lane by lane, with R_PTR0 back at 0x0400
    function automatic void fill_vectors();
      emit('{enc_u(S_MOVI, R_PTR0, 16'h0400)});
      for (int i = 0; i < 24; i++) begin
        emit('{enc_u(S_MOVI, 9, rnd(0, 131071))});
        emit('{enc_v(CLS_V0, V_BCAST, 24, 9, 0, 0, 0), enc_m(LS_VLD, i, R_PTR0, 0, 1, 0)});
        emit('{enc_v(CLS_V1, V_ADD, i, i, 24, 0, 0)});
      end
      emit('{enc_u(S_MOVI, R_PTR0, 16'h0400)});
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});
    endfunction

    function automatic void fft_program();
      int unsigned at;

      // Samples in v0 to v23, each lane its own value
      fill_vectors();

      // Each of the four sources
      pair_case("x0 from V1 ALU", '{enc_v(CLS_V1, V_ADD, 4, 20, 21, 0, 0)},
                '{enc_fft4(10, 4, 6, 1, 0)}, 2);
      pair_case("x1 from V1 ALU", '{enc_v(CLS_V1, V_ADD, 5, 20, 21, 0, 0)},
                '{enc_fft4(12, 4, 6, 2, 1)}, 2);
      pair_case("x2 from V0 ALU", '{enc_v(CLS_V0, V_SUB, 6, 22, 23, 0, 0)},
                '{enc_fft4(14, 4, 6, 3, 2)}, 2);
      pair_case("x3 from V1 ALU", '{enc_v(CLS_V1, V_ADD, 7, 20, 22, 0, 0)},
                '{enc_fft4(16, 4, 6, 8, 3)}, 2);
      pair_case("x1 from VMUL pair", '{enc_v(CLS_V0, 6'h20, 4, 20, 21, 0, 0)},
                '{enc_fft4(18, 4, 6, 9, 4)}, 2);
      pair_case("x3 from VLD", '{enc_m(LS_VLD, 7, R_PTR0, 0, 0, 0)},
                '{enc_fft4(10, 4, 6, 10, 5)}, 4);
      pair_case("x2 from VLD", '{enc_m(LS_VLD, 6, R_PTR0, 0, 0, 0)},
                '{enc_fft4(12, 4, 6, 11, 6)}, 4);
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Destination pair written by the bundle just before: lanes kept without a wait
      pair_case("vd from V1 ALU", '{enc_v(CLS_V1, V_ADD, 10, 20, 21, 0, 0)},
                '{enc_fft4(10, 2, 6, 4, 1)}, 1);
      pair_case("vd + 1 from V1 ALU", '{enc_v(CLS_V1, V_SUB, 11, 20, 21, 0, 0)},
                '{enc_fft4(10, 2, 6, 12, 2)}, 1);
      pair_case("pair from VMUL", '{enc_v(CLS_V0, 6'h20, 12, 20, 21, 0, 0)},
                '{enc_fft4(12, 2, 6, 5, 3)}, 1);
      pair_case("pair from VFFT4", '{enc_fft4(14, 2, 6, 0, 5)}, '{enc_fft4(14, 0, 8, 13, 6)}, 1);
      pair_case("vd from VLD", '{enc_m(LS_VLD, 16, R_PTR0, 0, 0, 7)},
                '{enc_fft4(16, 2, 6, 1, 7)}, 4);
      pair_case("vd + 1 from VLD", '{enc_m(LS_VLD, 17, R_PTR0, 0, 0, 3)},
                '{enc_fft4(16, 2, 6, 6, 4)}, 4);
      gap_name.push_back("vd from VLD, one bundle between");
      gap_from.push_back(addr);
      emit('{enc_m(LS_VLD, 18, R_PTR0, 0, 0, 0)});
      emit('{enc_r(S_NOP, 0, 0, 0)});
      gap_to.push_back(addr);
      emit('{enc_fft4(18, 2, 6, 7, 1)});
      gap_cycles.push_back(4);
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Writes at both edges around EX1: vd two bundles ahead, vd + 1 one bundle ahead
      emit('{enc_v(CLS_V1, V_ADD, 20, 3, 5, 0, 0)});
      emit('{enc_v(CLS_V1, V_SUB, 21, 3, 5, 0, 0), enc_r(S_ADD, 9, 1, 2)});
      emit('{enc_fft4(20, 8, 12, 2, 2)});
      emit('{enc_v(CLS_V0, V_ADD, 20, 3, 5, 0, 0), enc_v(CLS_V1, V_SUB, 21, 3, 5, 0, 0)});
      emit('{enc_r(S_NOP, 0, 0, 0)});
      emit('{enc_fft4(20, 8, 12, 3, 3)});
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Destination overlapping the sources, and p0
      emit('{enc_fft4(2, 2, 6, 1, 1)});
      emit('{enc_fft4(6, 2, 6, 9, 2)});
      emit('{enc_fft4(8, 8, 8, 4, 3)});
      emit('{enc_fft4(10, 2, 6, 0, 0)});
      emit('{enc_fft4(2, 2, 2, 14, 0)});
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Masked tail of an element loop, its destination written in the bundle before
      at = addr;
      emit('{'0});
      emit('{enc_v(CLS_V1, V_ADD, 22, 22, 3, 0, 0), enc_v(CLS_V0, V_ADD, 13, 13, 5, 0, 0)});
      emit('{enc_fft4(22, 12, 4, 5, 0)});
      imem[at[31:2]] = enc_li(0, 1, 13, int'(addr - at) / 4) | 32'h8000_0000;
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Bundle rule 4 and the illegal forms
      illegal_case('{enc_fft4(10, 2, 6, 0, 0), enc_v(CLS_V1, V_ADD, 11, 3, 4, 0, 0)});
      illegal_case('{enc_fft4(10, 2, 6, 0, 0), enc_m(LS_VLD, 10, R_PTR0, 0, 0, 0)});
      illegal_case('{enc_fft4(11, 2, 6, 0, 0)});
      illegal_case('{enc_fft4(10, 3, 6, 0, 0)});
      illegal_case('{enc_fft4(10, 2, 7, 0, 0)});
      emit('{enc_fft4(10, 2, 6, 15, 1), enc_v(CLS_V1, V_ADD, 12, 10, 11, 0, 0)});
    endfunction

    // ------------------------------------------------------------------------
    // QPP engines
    // ------------------------------------------------------------------------
    // Engine setups use r10, r11 (Q0) and r12, r13 (Q1), and the lane templates v25 to v28 and
    // the scratch line at 0x0F00 with r21 and r22.
    localparam int QPP_SCRATCH = 'h0F00;
    localparam int QPP_BASE[2] = '{'h0200, 'h0802};
    localparam int QPP_K[2] = '{72, 40};
    localparam int QPP_F1[2] = '{1, 3};
    localparam int QPP_F2[2] = '{6, 10};

    function automatic logic [31:0] enc_extr(int rd, int va, int lane, int pred);
      return enc_v(CLS_V0, V0_EXTR, rd, va, 0, lane, pred);
    endfunction

    function automatic void set_scalar(int rd, logic [31:0] value);
      emit('{enc_u(S_MOVI, rd, int'(value[15:0]))});
      emit('{enc_u(S_MOVHI, rd, int'(value[31:16]))});
    endfunction

    function automatic void load_lanes(int vreg, int values[8], int scratch);
      emit('{enc_u(S_MOVI, 22, scratch)});
      for (int k = 0; k < 4; k++) begin
        emit('{enc_u(S_MOVI, 21, values[2*k])});
        emit('{enc_u(S_MOVHI, 21, values[2*k+1])});
        emit('{enc_m(LS_SW, 21, 22, 0, 1, 0)});
      end
      emit('{enc_u(S_MOVI, 22, scratch)});
      emit('{enc_m(LS_VLD, vreg, 22, 0, 0, 0)});
    endfunction

    // Lane indices pi(x + j) and increments of the interleaver f1 i + f2 i^2 mod k
    function automatic void qpp_start(int q, int x, output int lane_p[8], output int lane_h[8],
                                      output int step);
      longint k, f1, f2;
      k  = QPP_K[q];
      f1 = QPP_F1[q];
      f2 = QPP_F2[q];
      for (int j = 0; j < 8; j++) begin
        longint i;
        i         = x + j;
        lane_p[j] = int'((f1 * i + f2 * i * i) % k);
        lane_h[j] = int'((8 * f1 + 16 * f2 * i + 64 * f2) % k);
      end
      step = int'((128 * f2) % k);
    endfunction

    // The descriptor carries set bits in the fields that QSETB ignores
    function automatic logic [31:0] qpp_descriptor(int k, int step);
      return {3'b101, 13'(step), 3'b011, 13'(k)};
    endfunction

    function automatic void qpp_templates();
      for (int q = 0; q < 2; q++) begin
        int lane_p[8], lane_h[8], step;
        qpp_start(q, 0, lane_p, lane_h, step);
        load_lanes(25 + 2 * q, lane_p, QPP_SCRATCH + 32 * q);
        load_lanes(26 + 2 * q, lane_h, QPP_SCRATCH + 32 * q + 16);
      end
    endfunction

    function automatic void qpp_setup(int q);
      int lane_p[8], lane_h[8], step;
      qpp_start(q, 0, lane_p, lane_h, step);
      set_scalar(10 + 2 * q, QPP_BASE[q]);
      set_scalar(11 + 2 * q, qpp_descriptor(QPP_K[q], step));
      emit('{enc_q(LS_QSETB, 0, 10 + 2 * q, 11 + 2 * q, q, 0)});
      emit('{enc_q(LS_QSETP, 25 + 2 * q, 0, 0, q, 0)});
      emit('{enc_q(LS_QSETH, 26 + 2 * q, 0, 0, q, 0)});
    endfunction

    function automatic void set_predicate(int pd, int value);
      emit('{enc_u(S_MOVI, 21, value)});
      emit('{{1'b0, 3'(CLS_S), S_PMOV, 2'd0, 3'(pd), 5'd21, 12'd0}});
    endfunction

    function automatic void qpp_program();
      int unsigned        at;
      logic        [31:0] readback;
      int                 duplicate[8] = '{1, 2, 3, 4, 5, 6, 7, 9};

      fill_vectors();
      set_predicate(5, 'hA5);
      set_predicate(6, 'h0F);
      set_predicate(7, 'h00);
      emit('{enc_u(S_MOVI, 15, 1)});
      qpp_templates();
      qpp_setup(0);
      qpp_setup(1);
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Sources of the setups
      pair_case("QSETB base from ALU", '{enc_i(S_ADDI, 10, 10, 0)},
                '{enc_q(LS_QSETB, 0, 10, 11, 0, 0)}, 1);
      pair_case("QSETB descriptor from MUL", '{enc_r(S_MUL, 11, 11, 15)},
                '{enc_q(LS_QSETB, 0, 10, 11, 0, 0)}, 2);
      pair_case("QSETP lanes from V1 ALU", '{enc_v(CLS_V1, V_MOV, 25, 25, 0, 0, 0)},
                '{enc_q(LS_QSETP, 25, 0, 0, 0, 0)}, 2);
      emit('{enc_u(S_MOVI, 22, QPP_SCRATCH + 16)});
      pair_case("QSETH lanes from VLD", '{enc_m(LS_VLD, 26, 22, 0, 0, 0)},
                '{enc_q(LS_QSETH, 26, 0, 0, 0, 0)}, 4);
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Setups and readbacks read no predicate, so a pending compare into p0 holds none of them
      pair_case("QSETB after a compare into p0", '{enc_v(CLS_V0, V_CMPEQ, 0, 1, 2, 0, 0)},
                '{enc_q(LS_QSETB, 0, 10, 11, 0, 0)}, 1);
      pair_case("QGETP after a compare into p0", '{enc_v(CLS_V1, V_CMPEQ, 0, 1, 2, 0, 0)},
                '{enc_q(LS_QGETP, 24, 0, 0, 1, 0)}, 1);
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Accesses and readbacks against their neighbours
      pair_case("VLDQ right after QSETH", '{enc_q(LS_QSETH, 26, 0, 0, 0, 0)},
                '{enc_q(LS_VLDQ, 1, 0, 0, 0, 0)}, 1);
      pair_case("VLDQ right after QSETB", '{enc_q(LS_QSETB, 0, 12, 13, 1, 0)},
                '{enc_q(LS_VLDQ, 2, 0, 0, 1, 5)}, 1);
      pair_case("reader of VLDQ", '{enc_q(LS_VLDQ, 3, 0, 0, 0, 0)},
                '{enc_v(CLS_V1, V_ADD, 4, 3, 3, 0, 0)}, 4);
      pair_case("V0 VEXTR of VLDQ", '{enc_q(LS_VLDQ, 5, 0, 0, 1, 6)}, '{enc_extr(16, 5, 2, 0)}, 4);
      pair_case("reader of V0 VEXTR", '{enc_extr(17, 5, 6, 0)}, '{enc_r(S_ADD, 18, 17, 15)}, 2);
      pair_case("VLDQ keeps lanes of an ALU result", '{enc_v(CLS_V1, V_ADD, 6, 7, 8, 0, 0)},
                '{enc_q(LS_VLDQ, 6, 0, 0, 0, 5)}, 2);
      pair_case("VSTQ data from V1 ALU", '{enc_v(CLS_V1, V_SUB, 9, 7, 8, 0, 0)},
                '{enc_q(LS_VSTQ, 9, 0, 0, 1, 0)}, 2);
      emit('{enc_u(S_MOVI, 22, QPP_SCRATCH)});
      pair_case("VSTQ data from VLD", '{enc_m(LS_VLD, 10, 22, 0, 0, 0)},
                '{enc_q(LS_VSTQ, 10, 0, 0, 0, 6)}, 4);
      pair_case("VLDQ after VSTQ", '{enc_q(LS_VSTQ, 11, 0, 0, 1, 0)},
                '{enc_q(LS_VLDQ, 12, 0, 0, 1, 0)}, 1);
      pair_case("reader of QGETB rd + 1", '{enc_q(LS_QGETB, 18, 0, 0, 0, 0)},
                '{enc_r(S_ADD, 20, 19, 15)}, 4);
      pair_case("V0 reader of QGETP", '{enc_q(LS_QGETP, 13, 0, 0, 1, 0)},
                '{enc_v(CLS_V0, V_ADD, 14, 13, 13, 0, 0)}, 4);
      pair_case("VSTQ of QGETH", '{enc_q(LS_QGETH, 15, 0, 0, 0, 0)},
                '{enc_q(LS_VSTQ, 15, 0, 0, 1, 7)}, 4);
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Both engines in one bundle, beside vector syllables
      emit('{enc_q(LS_VLDQ, 16, 0, 0, 0, 0), enc_q(LS_QGETB, 18, 0, 0, 1, 0)});
      readback = enc_q(LS_QGETP, 18, 0, 0, 0, 0);
      emit('{enc_q(LS_VSTQ, 17, 0, 0, 1, 5), readback, enc_extr(9, 16, 3, 0)});
      readback = enc_q(LS_QGETH, 19, 0, 0, 1, 0);
      emit('{readback, enc_q(LS_VLDQ, 20, 0, 0, 0, 6), enc_extr(10, 16, 4, 0)});
      emit('{enc_extr(7, 20, 1, 5), enc_v(CLS_V1, 6'h26, 8, 20, 0, 2, 5)});
      emit('{enc_q(LS_QGETB, 18, 0, 0, 0, 0), enc_q(LS_QGETH, 21, 0, 0, 1, 0)});
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Masked tail of an element loop: lane 6 of the last pass is off
      at = addr;
      emit('{'0});
      emit('{enc_q(LS_VLDQ, 22, 0, 0, 0, 0)});
      emit('{enc_q(LS_VSTQ, 22, 0, 0, 1, 5), enc_extr(9, 22, 6, 0)});
      imem[at[31:2]] = enc_li(0, 1, 13, int'(addr - at) / 4) | 32'h8000_0000;
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Faults of Q1 leave it unchanged, and an access without lanes advances it
      set_scalar(20, QPP_BASE[1] + 1);
      emit('{enc_q(LS_QSETB, 0, 20, 13, 1, 0)});
      illegal_case('{enc_q(LS_VLDQ, 22, 0, 0, 1, 0)});
      illegal_case('{enc_q(LS_VSTQ, 22, 0, 0, 1, 7)});
      set_scalar(20, QPP_SCRATCH);
      emit('{enc_q(LS_QSETB, 0, 20, 13, 1, 0)});
      illegal_case('{enc_q(LS_VLDQ, 22, 0, 0, 1, 6)});
      illegal_case('{enc_q(LS_VSTQ, 22, 0, 0, 1, 0)});
      set_scalar(20, qpp_descriptor(5, 0));
      emit('{enc_q(LS_QSETB, 0, 12, 20, 1, 0)});
      illegal_case('{enc_q(LS_VLDQ, 22, 0, 0, 1, 0)});
      illegal_case('{enc_q(LS_VSTQ, 22, 0, 0, 1, 5)});
      qpp_setup(1);
      load_lanes(29, duplicate, QPP_SCRATCH + 64);
      emit('{enc_q(LS_QSETP, 29, 0, 0, 1, 0)});
      illegal_case('{enc_q(LS_VLDQ, 22, 0, 0, 1, 0)});
      illegal_case('{enc_q(LS_VSTQ, 22, 0, 0, 1, 6)});
      qpp_setup(1);
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Bundle rules 4, 7 and 8 and the illegal forms
      illegal_case('{enc_q(LS_VLDQ, 22, 0, 0, 0, 0), enc_q(LS_VSTQ, 23, 0, 0, 1, 0)});
      illegal_case('{enc_q(LS_VLDQ, 22, 0, 0, 0, 0), enc_q(LS_VLDQ, 23, 0, 0, 1, 0)});
      illegal_case('{enc_q(LS_VLDQ, 22, 0, 0, 0, 0), enc_m(LS_LW, 3, R_PTR1, 0, 0, 0)});
      illegal_case('{enc_m(LS_VST, 3, R_PTR1, 0, 0, 0), enc_q(LS_VSTQ, 22, 0, 0, 1, 0)});
      illegal_case('{enc_q(LS_VSTQ, 22, 0, 0, 0, 0), enc_m(LS_SW, 3, R_PTR1, 0, 0, 0)});
      illegal_case('{enc_q(LS_QSETB, 0, 10, 11, 0, 0), enc_q(LS_QGETP, 22, 0, 0, 0, 0)});
      illegal_case('{enc_q(LS_QGETB, 18, 0, 0, 1, 0), enc_q(LS_QGETH, 22, 0, 0, 1, 0)});
      illegal_case('{enc_q(LS_VLDQ, 22, 0, 0, 1, 0), enc_q(LS_QSETH, 26, 0, 0, 1, 0)});
      illegal_case('{enc_q(LS_QGETB, 19, 0, 0, 0, 0)});
      illegal_case('{enc_q(LS_VLDQ, 22, 0, 0, 0, 0) | 32'h0000_0008});
      illegal_case('{enc_q(LS_VSTQ, 22, 0, 0, 1, 0) | 32'h0000_0020});
      illegal_case('{enc_q(LS_VLDQ, 22, 4, 0, 0, 0)});
      illegal_case('{enc_q(LS_VSTQ, 22, 0, 3, 0, 0)});
      illegal_case('{enc_q(LS_QSETB, 0, 10, 11, 0, 2)});
      illegal_case('{enc_q(LS_QSETB, 1, 10, 11, 0, 0)});
      illegal_case('{enc_q(LS_QSETP, 25, 0, 3, 0, 0)});
      illegal_case('{enc_q(LS_QSETH, 26, 1, 0, 0, 0)});
      illegal_case('{enc_q(LS_QGETP, 22, 0, 0, 0, 1)});
      illegal_case('{enc_q(LS_QGETH, 22, 0, 0, 1, 0) | 32'h0000_0010});
      illegal_case('{enc_q(LS_QGETB, 18, 0, 2, 0, 0)});
      illegal_case('{enc_q(6'h18, 22, 0, 0, 0, 0)});
      illegal_case('{enc_q(LS_QGETB, 18, 0, 0, 0, 0), enc_i(S_ADDI, 19, 1, 1)});
      illegal_case('{enc_q(LS_VLDQ, 3, 0, 0, 0, 0), enc_v(CLS_V1, V_ADD, 3, 1, 2, 0, 0)});
      illegal_case('{enc_q(LS_QGETP, 4, 0, 0, 0, 0), enc_v(CLS_V0, V_ADD, 4, 1, 2, 0, 0)});
      illegal_case('{enc_extr(5, 1, 3, 0) | 32'h0000_0040});
      illegal_case('{enc_extr(5, 1, 3, 0), enc_r(S_ADD, 5, 1, 2)});
      illegal_case('{enc_extr(5, 1, 3, 0), enc_v(CLS_V1, 6'h26, 5, 2, 0, 1, 0)});
      illegal_case('{enc_extr(18, 1, 3, 0), enc_q(LS_QGETB, 18, 0, 0, 1, 0)});

      // Legal neighbours
      emit('{enc_q(LS_VLDQ, 22, 0, 0, 0, 0), enc_q(LS_QSETB, 0, 12, 13, 1, 0)});
      emit('{enc_q(LS_QGETH, 23, 0, 0, 0, 0), enc_m(LS_LW, 3, R_PTR1, 0, 0, 0)});
      emit('{enc_m(LS_VST, 3, R_PTR1, 0, 0, 0), enc_q(LS_QGETB, 18, 0, 0, 1, 0)});
      emit('{enc_extr(5, 1, 3, 0), enc_v(CLS_V1, 6'h26, 6, 2, 0, 1, 0)});
      emit('{enc_v(CLS_V0, V0_EXTR, 4, 3, 9, 7, 0)});
      emit('{enc_extr(7, 2, 1, 5)});
      emit('{enc_extr(8, 2, 2, 5)});
      repeat (3) emit('{enc_r(S_NOP, 0, 0, 0)});

      // Engines into registers for the final compare
      emit('{enc_q(LS_QGETB, 10, 0, 0, 0, 0), enc_q(LS_QGETP, 24, 0, 0, 1, 0)});
      emit('{enc_q(LS_QGETB, 12, 0, 0, 1, 0), enc_q(LS_QGETH, 25, 0, 0, 0, 0)});
      emit('{enc_q(LS_QGETP, 26, 0, 0, 0, 0), enc_q(LS_QGETH, 27, 0, 0, 1, 0)});
    endfunction

    // A gather or scatter among random syllables, or a readback or setup beside one. The
    // engines keep to their interleavers, so only the lane masks vary.
    function automatic void qpp_unit();
      logic [31:0] syls   [$];
      logic [31:0] s;
      int          engine;
      int          other;
      int          kind;
      s_used = '0;
      v_used = '0;
      p_used = '0;
      s_used[R_PTR0] = 1;
      s_used[R_PTR1] = 1;
      engine = rnd(0, 1);
      kind = rnd(0, 9);
      other = (kind < 6) ? 1 - engine : engine;
      if (kind == 9) begin
        qpp_setup(engine);
        return;
      end
      if (kind < 6) begin
        int vt;
        vt = rnd(0, 15);
        if (rnd(0, 1) == 0) begin
          v_used[vt] = 1;
          syls.push_back(enc_q(LS_VLDQ, vt, 0, 0, engine, rnd(0, 7)));
        end else begin
          syls.push_back(enc_q(LS_VSTQ, vt, 0, 0, engine, rnd(0, 7)));
        end
      end
      if (kind >= 3) begin
        int choice;
        int rd;
        choice = rnd(0, 2);
        if (choice == 0) begin
          do rd = 2 * rnd(1, 10); while (s_used[rd] || s_used[rd+1]);
          s_used[rd]   = 1;
          s_used[rd+1] = 1;
          syls.push_back(enc_q(LS_QGETB, rd, 0, 0, other, 0));
        end else begin
          do rd = rnd(0, 15); while (v_used[rd]);
          v_used[rd] = 1;
          syls.push_back(enc_q((choice == 1) ? LS_QGETP : LS_QGETH, rd, 0, 0, other, 0));
        end
      end
      if (chance(70)) begin
        s = scalar_syllable();
        if (s != 0) syls.push_back(s);
      end
      if (chance(p_vec)) begin
        s = vector_syllable(0);
        if (s != 0) syls.push_back(s);
      end
      if (chance(p_vec)) begin
        s = vector_syllable(1);
        if (s != 0) syls.push_back(s);
      end
      shuffle_emit(syls);
    endfunction

    // ------------------------------------------------------------------------
    // Whole program
    // ------------------------------------------------------------------------
    function automatic void build(bit vvacs = 0, bit fft = 0, bit qpp = 0);
      foreach (imem[i]) imem[i] = 32'h8000_0000;
      addr = START_PC;
      emit('{enc_u(S_MOVI, R_EPCA, 16'h5000)});
      emit('{enc_u(S_MOVHI, R_EPCA, int'(EPC_ADDR >> 16))});
      emit('{enc_u(S_MOVI, R_PTR0, 16'h0400)});
      emit('{enc_u(S_MOVI, R_PTR1, 16'h0A00)});
      emit('{enc_u(S_MOVI, R_FREE, 16)});
      for (int i = 1; i <= 16; i++) begin
        emit('{enc_u(S_MOVI, i, rnd(0, 131071)), enc_v(CLS_V0, V_BCAST, i - 1, i, 0, 0, 0)});
      end
      for (int i = 1; i < 8; i++) emit('{enc_p(S_PMOV, i, 0, 0) | (32'(rnd(1, 16)) << 12)});

      if (vvacs) vvacs_program();
      if (fft) fft_program();
      if (qpp) qpp_program();
      if (p_qpp > 0 && !qpp) begin
        qpp_templates();
        qpp_setup(0);
        qpp_setup(1);
      end
      for (int u = 0; u < unit_count && addr < TVEC - 32'h400 && !vvacs && !fft && !qpp; u++) begin
        int pick;
        pick = rnd(0, 99);
        if (u % 8 == 7) begin
          emit('{enc_u(S_MOVI, R_PTR0, 16 * rnd(32, 96))});
          emit('{enc_u(S_MOVI, R_PTR1, 16 * rnd(128, 200))});
        end
        if (pick < p_branch) branch_unit();
        else if (pick < p_branch + p_loop) loop_unit();
        else if (pick < p_branch + p_loop + p_fault) fault_unit();
        else if (pick < p_branch + p_loop + p_fault + p_wfi) wfi_unit();
        else if (chance(p_qpp)) qpp_unit();
        else plain_bundle();
      end
      end_pc = addr;
      emit('{'0});
      emit('{enc_j(S_J, 0)});

      // Trap handler: count, point EPC at the resume address, return. An
      // interrupt returns to the bundle it replaced, so its handler leaves EPC.
      addr = TVEC;
      if (irq_handler) begin
        emit('{enc_i(S_ADDI, R_TRAPS, R_TRAPS, 1)});
      end else begin
        emit('{enc_i(S_ADDI, R_TRAPS, R_TRAPS, 1), enc_m(LS_SW, R_CONT, R_EPCA, 0, 0, 0)});
      end
      emit('{{1'b0, 3'(CLS_S), S_RETT, 22'd0}});
    endfunction

  endclass

endpackage

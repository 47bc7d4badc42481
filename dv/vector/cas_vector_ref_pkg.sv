// ============================================================================
// cas_vector_ref_pkg.sv : reference model of the vector slots
// ============================================================================
package cas_vector_ref_pkg;
  import cas_pkg::*;

  // --------------------------------------------------------------------------
  // Expected result and the fields that decode will write
  // --------------------------------------------------------------------------
  typedef struct {
    logic [VLEN-1:0]     vd;
    logic [VLEN-1:0]     vd1;
    logic [31:0]         rd;
    logic [LANES-1:0]    pd;
    logic [STICKY_W-1:0] sat;
    bit                  has_vd;
    bit                  has_vd1;
    bit                  has_rd;
    bit                  has_pd;
  } expect_t;

  // Trellis of the constituent code, typed from the ISA table
  localparam int NEXT_STATE[8][2] = '{
      '{0, 4},
      '{4, 0},
      '{5, 1},
      '{1, 5},
      '{2, 6},
      '{6, 2},
      '{7, 3},
      '{3, 7}
  };
  localparam int PARITY[8][2] = '{
      '{0, 1},
      '{0, 1},
      '{1, 0},
      '{1, 0},
      '{1, 0},
      '{1, 0},
      '{0, 1},
      '{0, 1}
  };

  class vector_ref;

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------
    static function longint get16(logic [VLEN-1:0] v, int i);
      return longint'($signed(v[16*i+:16]));
    endfunction

    static function longint get32(logic [VLEN-1:0] v, int i);
      return longint'($signed(v[32*i+:32]));
    endfunction

    static function longint clamp(longint x, longint low, longint high, ref bit clipped);
      if (x > high) begin
        clipped = 1;
        return high;
      end
      if (x < low) begin
        clipped = 1;
        return low;
      end
      return x;
    endfunction

    static function longint sat16(longint x, ref bit clipped);
      return clamp(x, -32768, 32767, clipped);
    endfunction

    static function longint sat32(longint x, ref bit clipped);
      return clamp(x, -(longint'(1) << 31), (longint'(1) << 31) - 1, clipped);
    endfunction

    static function longint rnd(longint x, int s);
      if (s == 0) return x;
      return (x + (longint'(1) << (s - 1))) >>> s;
    endfunction

    static function int field(logic [OPND_W-1:0] op, int msb, int lsb);
      return int'((32'(op) >> lsb) & ((1 << (msb - lsb + 1)) - 1));
    endfunction

    // ------------------------------------------------------------------------
    // Vector ALU, section 6.1
    // ------------------------------------------------------------------------
    static function expect_t alu(v_issue_t issue);
      expect_t e;
      int opc = field(issue.op, 27, 22);
      int f4 = field(issue.op, 6, 3);
      longint a, b, r, sum, best;
      int best_lane;
      bit clipped, enabled, any;
      e = '{default: '0};
      e.vd = issue.vd;
      e.has_vd = 1;
      sum = 0;
      any = 0;
      best = -32768;
      best_lane = 0;
      for (int i = 0; i < LANES; i++) begin
        a = get16(issue.va, i);
        b = get16(issue.vb, i);
        clipped = 0;
        enabled = issue.mask[i];
        r = 0;
        case (opc)
          'h00: r = a + b;
          'h01: r = a - b;
          'h02: r = sat16(a + b, clipped);
          'h03: r = sat16(a - b, clipped);
          'h04: r = (a < b) ? a : b;
          'h05: r = (a > b) ? a : b;
          'h06: r = sat16((a < 0) ? -a : a, clipped);
          'h07: r = sat16(-a, clipped);
          'h08: r = a & b;
          'h09: r = a | b;
          'h0A: r = a ^ b;
          'h0B: r = a << f4;
          'h0C: r = a >>> f4;
          'h0D: r = (a & 'hFFFF) >> f4;
          'h0E: r = sat16(a * (longint'(1) << f4), clipped);
          'h0F: begin
            enabled = issue.tail[i];
            r = issue.mask[i] ? a : b;
          end
          'h10: e.pd[i] = issue.mask[i] && (a == b);
          'h11: e.pd[i] = issue.mask[i] && (a < b);
          'h12: e.pd[i] = issue.mask[i] && (a <= b);
          'h13: r = longint'($signed(issue.rs[15:0]));
          'h14: r = longint'($signed(issue.op[16:7]));
          'h15: r = a;
          default: ;
        endcase
        if (opc inside {['h10 : 'h12], ['h16 : 'h18]}) continue;
        if (enabled) begin
          e.vd[16*i+:16] = r[15:0];
          if (clipped) e.sat[STK_VALU] = 1;
        end
      end
      for (int i = 0; i < LANES; i++) begin
        if (!issue.mask[i]) continue;
        a = get16(issue.va, i);
        sum += a;
        if (!any || a > best) begin
          best = a;
          best_lane = i;
        end
        any = 1;
      end
      case (opc)
        'h10, 'h11, 'h12: begin
          e.has_vd = 0;
          e.has_pd = 1;
        end
        'h16: begin
          e.has_vd = 0;
          e.has_rd = 1;
          e.rd = sum[31:0];
        end
        'h17: begin
          e.has_vd = 0;
          e.has_rd = 1;
          e.rd = best[31:0];
        end
        'h18: begin
          e.has_vd = 0;
          e.has_rd = 1;
          e.rd = best_lane;
        end
        default: ;
      endcase
      return e;
    endfunction

    // ------------------------------------------------------------------------
    // Multiply-accumulate, section 6.2
    // ------------------------------------------------------------------------
    static function expect_t mac(v_issue_t issue);
      expect_t e;
      int opc = field(issue.op, 27, 22);
      int f4 = field(issue.op, 6, 3);
      longint acc[LANES], x[LANES], ar, ai, br, bi, r;
      bit clipped;
      e = '{default: '0};
      e.vd = issue.vd;
      e.vd1 = issue.vd1;
      for (int i = 0; i < LANES; i++) begin
        acc[i] = (i < 4) ? get32(issue.vd, i) : get32(issue.vd1, i - 4);
      end
      for (int k = 0; k < 4; k++) begin
        ar = get16(issue.va, 2 * k);
        ai = get16(issue.va, 2 * k + 1);
        br = get16(issue.vb, 2 * k);
        bi = get16(issue.vb, 2 * k + 1);
        case (opc)
          'h20, 'h28: begin
            x[2*k]   = ar * br;
            x[2*k+1] = ai * bi;
          end
          'h21: begin
            x[2*k]   = acc[2*k] + ar * br;
            x[2*k+1] = acc[2*k+1] + ai * bi;
          end
          'h22: begin
            x[2*k]   = acc[2*k] - ar * br;
            x[2*k+1] = acc[2*k+1] - ai * bi;
          end
          'h23, 'h29: begin
            x[2*k]   = ar * br - ai * bi;
            x[2*k+1] = ar * bi + ai * br;
          end
          'h24: begin
            x[2*k]   = acc[2*k] + ar * br - ai * bi;
            x[2*k+1] = acc[2*k+1] + ar * bi + ai * br;
          end
          'h25: begin
            x[2*k]   = ar * br + ai * bi;
            x[2*k+1] = ai * br - ar * bi;
          end
          'h26: begin
            x[2*k]   = acc[2*k] + ar * br + ai * bi;
            x[2*k+1] = acc[2*k+1] + ai * br - ar * bi;
          end
          default: begin
            x[2*k]   = (2 * k < 4) ? get32(issue.va, 2 * k) : get32(issue.vb, 2 * k - 4);
            x[2*k+1] = (2 * k + 1 < 4) ? get32(issue.va, 2 * k + 1) : get32(issue.vb, 2 * k - 3);
          end
        endcase
      end
      if (opc inside {'h27, 'h28, 'h29}) begin
        e.has_vd = 1;
        for (int i = 0; i < LANES; i++) begin
          clipped = 0;
          r = sat16(rnd(x[i], f4), clipped);
          if (!issue.mask[i]) continue;
          e.vd[16*i+:16] = r[15:0];
          if (clipped) e.sat[STK_MAC] = 1;
        end
      end else begin
        e.has_vd  = 1;
        e.has_vd1 = 1;
        for (int i = 0; i < LANES; i++) begin
          clipped = 0;
          r = (opc == 'h20) ? x[i] : sat32(x[i], clipped);
          if (!issue.mask[i]) continue;
          if (i < 4) e.vd[32*i+:32] = r[31:0];
          else e.vd1[32*(i-4)+:32] = r[31:0];
          if (clipped) e.sat[STK_MAC] = 1;
        end
      end
      return e;
    endfunction

    // ------------------------------------------------------------------------
    // Permutes, section 6.3
    // ------------------------------------------------------------------------
    static function expect_t perm(v_issue_t issue);
      expect_t e;
      int opc = field(issue.op, 27, 22);
      int f4 = field(issue.op, 6, 3);
      int h = f4 & 1;
      int sel = f4 & 7;
      logic [15:0] r[LANES];
      logic [31:0] ea[4], eb[4], re[4];
      e = '{default: '0};
      e.vd = issue.vd;
      e.has_vd = 1;
      for (int j = 0; j < 4; j++) begin
        ea[j] = issue.va[32*j+:32];
        eb[j] = issue.vb[32*j+:32];
      end
      for (int i = 0; i < LANES; i++) r[i] = issue.vd[16*i+:16];
      case (opc)
        'h20:
        for (int j = 0; j < 4; j++) begin
          r[2*j]   = issue.va[16*(j+4*h)+:16];
          r[2*j+1] = issue.vb[16*(j+4*h)+:16];
        end
        'h21:
        for (int j = 0; j < 4; j++) begin
          r[j]   = issue.va[16*(2*j+h)+:16];
          r[j+4] = issue.vb[16*(2*j+h)+:16];
        end
        'h22, 'h23: begin
          if (opc == 'h22) re = '{ea[2*h], eb[2*h], ea[2*h+1], eb[2*h+1]};
          else re = '{ea[h], ea[2+h], eb[h], eb[2+h]};
          for (int j = 0; j < 4; j++) begin
            r[2*j]   = re[j][15:0];
            r[2*j+1] = re[j][31:16];
          end
        end
        'h24: for (int i = 0; i < LANES; i++) r[i] = issue.va[16*((i+sel)%8)+:16];
        'h25: for (int i = 0; i < LANES; i++) r[i] = issue.va[16*sel+:16];
        'h26: begin
          e.has_vd = 0;
          e.has_rd = 1;
          e.rd = 32'(get16(issue.va, sel));
        end
        'h27: r[sel] = issue.rs[15:0];
        'h28: for (int i = 0; i < LANES; i++) r[i] = issue.va[16*(issue.vb[16*i+:3])+:16];
        'h29: for (int i = 0; i < LANES; i++) r[i] = issue.va[16*(7-i)+:16];
        default: ;
      endcase
      for (int i = 0; i < LANES; i++) if (issue.mask[i]) e.vd[16*i+:16] = r[i];
      return e;
    endfunction

    // ------------------------------------------------------------------------
    // Soft-bit pack and unpack, section 6.4
    // ------------------------------------------------------------------------
    static function int soft_width(int opc);
      case (opc)
        'h30, 'h33: return 8;
        'h31, 'h34: return 6;
        default: return 4;
      endcase
    endfunction

    static function expect_t pack(v_issue_t issue);
      expect_t e;
      int opc = field(issue.op, 27, 22);
      int s = field(issue.op, 6, 3);
      int g = field(issue.op, 7, 7);
      int w = soft_width(opc);
      longint limit = (longint'(1) << (w - 1)) - 1;
      longint x, mag, q, h;
      bit clipped;
      e = '{default: '0};
      e.has_vd = 1;
      h = (s == 0) ? 0 : (longint'(1) << (s - 1));
      if (opc <= 'h32) begin
        e.vd = '0;
        for (int j = 0; j < 16; j++) begin
          x = (j < 8) ? get16(issue.va, j) : get16(issue.vb, j - 8);
          if (!issue.mask[j%8]) continue;
          mag = ((x < 0 ? -x : x) + h) >> s;
          if (mag > limit) begin
            mag = limit;
            e.sat[STK_PACK] = 1;
          end
          q = (x < 0) ? -mag : mag;
          for (int bit_index = 0; bit_index < w; bit_index++) begin
            e.vd[w*j+bit_index] = q[bit_index];
          end
        end
      end else begin
        e.vd = issue.vd;
        for (int i = 0; i < LANES; i++) begin
          q = 0;
          for (int bit_index = 0; bit_index < w; bit_index++) begin
            q[bit_index] = issue.va[8*w*g+w*i+bit_index];
          end
          if (q[w-1]) q = q - (longint'(1) << w);
          clipped = 0;
          x = sat16(q * (longint'(1) << s), clipped);
          if (!issue.mask[i]) continue;
          e.vd[16*i+:16] = x[15:0];
          if (clipped) e.sat[STK_PACK] = 1;
        end
      end
      return e;
    endfunction

    // ------------------------------------------------------------------------
    // Turbo butterfly, section 6.5
    // ------------------------------------------------------------------------
    static function longint branch(int u, int p, longint lsa, longint lp);
      return u * lsa + p * lp;
    endfunction

    static function expect_t acs(v_issue_t issue);
      expect_t e;
      int opc = field(issue.op, 27, 22);
      longint lsa = longint'($signed(issue.rs[15:0]));
      longint lp = longint'($signed(issue.rs[31:16]));
      longint m[8], cand, r;
      bit seen[8], clipped;
      e = '{default: '0};
      e.vd = issue.vd;
      e.has_vd = 1;
      for (int n = 0; n < 8; n++) seen[n] = 0;
      for (int s = 0; s < 8; s++) begin
        for (int u = 0; u < 2; u++) begin
          if (opc == 'h38) begin
            cand = get16(issue.va, s) + branch(u, PARITY[s][u], lsa, lp);
            if (!seen[NEXT_STATE[s][u]] || cand > m[NEXT_STATE[s][u]]) m[NEXT_STATE[s][u]] = cand;
            seen[NEXT_STATE[s][u]] = 1;
          end else begin
            cand = get16(issue.va, NEXT_STATE[s][u]) + branch(u, PARITY[s][u], lsa, lp);
            if (!seen[s] || cand > m[s]) m[s] = cand;
            seen[s] = 1;
          end
        end
      end
      for (int n = 0; n < 8; n++) begin
        clipped = 0;
        r = sat16(m[n] - m[0], clipped);
        if (!issue.mask[n]) continue;
        e.vd[16*n+:16] = r[15:0];
        if (clipped) e.sat[STK_TURBO] = 1;
      end
      return e;
    endfunction

    static function expect_t ext(v_issue_t issue);
      expect_t e;
      int lane = field(issue.op, 2, 0);
      longint lp = longint'($signed(issue.rs[31:16]));
      longint best[2], cand, r;
      bit clipped;
      e = '{default: '0};
      e.vd = issue.vd;
      e.has_vd = 1;
      for (int u = 0; u < 2; u++) begin
        for (int s = 0; s < 8; s++) begin
          cand = get16(issue.va, s) + PARITY[s][u] * lp + get16(issue.vb, NEXT_STATE[s][u]);
          if (s == 0 || cand > best[u]) best[u] = cand;
        end
      end
      clipped = 0;
      r = sat16(best[1] - best[0], clipped);
      if (issue.tail[lane]) begin
        e.vd[16*lane+:16] = r[15:0];
        if (clipped) e.sat[STK_TURBO] = 1;
      end
      return e;
    endfunction

    // ------------------------------------------------------------------------
    // Radix-4 FFT butterfly, section 6.7
    // ------------------------------------------------------------------------
    // The slot returns every lane of both destinations and the pipe merges the
    // disabled lanes, so only the flag follows the mask here.
    static function expect_t fft4(v_issue_t issue);
      expect_t e;
      int half = field(issue.op, 6, 6);
      int inverse = field(issue.op, 5, 5);
      int s = field(issue.op, 4, 3);
      longint x0[2], x1[2], x2[2], x3[2], a0[2], a1[2], b0[2], b1[2], rb1[2];
      longint y[4][2], r;
      bit clipped;
      e = '{default: '0};
      e.has_vd = 1;
      e.has_vd1 = 1;
      for (int k = 0; k < 4; k++) begin
        for (int p = 0; p < 2; p++) begin
          x0[p] = get16(issue.va, 2 * k + p);
          x1[p] = get16(issue.vd, 2 * k + p);
          x2[p] = get16(issue.vb, 2 * k + p);
          x3[p] = get16(issue.vd1, 2 * k + p);
          a0[p] = x0[p] + x2[p];
          a1[p] = x0[p] - x2[p];
          b0[p] = x1[p] + x3[p];
          b1[p] = x1[p] - x3[p];
        end
        if (inverse == 0) rb1 = '{b1[1], -b1[0]};
        else rb1 = '{-b1[1], b1[0]};
        for (int p = 0; p < 2; p++) begin
          y[0][p] = a0[p] + b0[p];
          y[1][p] = a1[p] + rb1[p];
          y[2][p] = a0[p] - b0[p];
          y[3][p] = a1[p] - rb1[p];
        end
        for (int p = 0; p < 2; p++) begin
          for (int out = 0; out < 2; out++) begin
            clipped = 0;
            r = sat16(rnd(y[2*half+out][p], s), clipped);
            if (out == 0) e.vd[16*(2*k+p)+:16] = r[15:0];
            else e.vd1[16*(2*k+p)+:16] = r[15:0];
            if (clipped && issue.mask[2*k+p]) e.sat[STK_VALU] = 1;
          end
        end
      end
      return e;
    endfunction

    // ------------------------------------------------------------------------
    // VEXTR in V0, section 6.1
    // ------------------------------------------------------------------------
    static function expect_t extract(v_issue_t issue);
      expect_t e;
      e = '{default: '0};
      e.vd = issue.vd;
      e.has_rd = 1;
      e.rd = 32'(get16(issue.va, field(issue.op, 6, 3) & 7));
      return e;
    endfunction

    // ------------------------------------------------------------------------
    // Slot dispatch
    // ------------------------------------------------------------------------
    static function expect_t execute(int slot, v_issue_t issue);
      int opc = field(issue.op, 27, 22);
      if (opc <= 'h18) return alu(issue);
      if (slot == 0) begin
        if (opc == 'h19) return extract(issue);
        if (opc == 'h30) return ext(issue);
        if (opc == 'h32) return fft4(issue);
        return mac(issue);
      end
      if (opc <= 'h29) return perm(issue);
      if (opc <= 'h35) return pack(issue);
      return acs(issue);
    endfunction

  endclass

endpackage

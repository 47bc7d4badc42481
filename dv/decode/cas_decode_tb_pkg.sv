// ============================================================================
// cas_decode_tb_pkg.sv : encoders, ISA reference model, program generator
// ============================================================================
package cas_decode_tb_pkg;
  import cas_pkg::*;

  // --------------------------------------------------------------------------
  // Bench memory map
  // --------------------------------------------------------------------------
  localparam int IMEM_WORDS = 16384;
  localparam logic [31:0] CODE_LIMIT = 32'(IMEM_WORDS * 4);
  localparam logic [31:0] START_PC = 32'h0000_0100;
  localparam logic [31:0] TVEC = 32'h0000_F000;
  localparam int DMEM_BYTES = 4096;
  localparam logic [31:0] EPC_ADDR = CTRL_BASE + 32'h0000_5000;

  // Registers the generator keeps for itself
  localparam int R_PTR0 = 24;
  localparam int R_PTR1 = 25;
  localparam int R_EPCA = 27;
  localparam int R_JUMP = 28;
  localparam int R_CONT = 29;
  localparam int R_TRAPS = 30;
  localparam int R_FREE = 23;

  logic [31:0] imem[IMEM_WORDS];

  // --------------------------------------------------------------------------
  // Encoders
  // --------------------------------------------------------------------------
  function automatic logic [31:0] enc_r(logic [5:0] op, int rd, int rs1, int rs2);
    return {1'b0, 3'(CLS_S), op, 5'(rd), 5'(rs1), 5'(rs2), 7'd0};
  endfunction

  function automatic logic [31:0] enc_i(logic [5:0] op, int rd, int rs1, int imm);
    return {1'b0, 3'(CLS_S), op, 5'(rd), 5'(rs1), 12'(imm)};
  endfunction

  function automatic logic [31:0] enc_u(logic [5:0] op, int rd, int imm);
    return {1'b0, 3'(CLS_S), op, 5'(rd), 17'(imm)};
  endfunction

  function automatic logic [31:0] enc_b(logic [5:0] op, int rs1, int rs2, int off);
    return {1'b0, 3'(CLS_S), op, 5'(rs1), 5'(rs2), 12'(off)};
  endfunction

  function automatic logic [31:0] enc_j(logic [5:0] op, int off);
    return {1'b0, 3'(CLS_S), op, 22'(off)};
  endfunction

  function automatic logic [31:0] enc_li(int loop, bit elem, int count, int end10);
    return {1'b0, 3'(CLS_S), S_LOOPI, 1'(loop), elem, 10'(count), 10'(end10)};
  endfunction

  function automatic logic [31:0] enc_lr(int loop, bit elem, int rs1, int end10);
    return {1'b0, 3'(CLS_S), S_LOOPR, 1'(loop), elem, 3'd0, 5'(rs1), 2'd0, 10'(end10)};
  endfunction

  function automatic logic [31:0] enc_p(logic [5:0] op, int pd, int pa, int pb);
    return {1'b0, 3'(CLS_S), op, 2'd0, 3'(pd), 2'd0, 3'(pa), 2'd0, 3'(pb), 7'd0};
  endfunction

  function automatic logic [31:0] enc_m(logic [5:0] op, int rt, int rb, int amode, int mode,
                                        int pred);
    return {1'b0, 3'(CLS_LS), op, 5'(rt), 5'(rb), 2'(amode), 7'(mode), 3'(pred)};
  endfunction

  // Format Q: vt, rd or vs in 21:17, rs1 16:12, rs2 11:7, engine 6, pred 2:0
  function automatic logic [31:0] enc_q(logic [5:0] op, int vt, int rs1, int rs2, int engine,
                                        int pred);
    return {1'b0, 3'(CLS_LS), op, 5'(vt), 5'(rs1), 5'(rs2), 1'(engine), 3'd0, 3'(pred)};
  endfunction

  function automatic logic [31:0] enc_v(syl_class_e cls, logic [5:0] op, int vd, int va, int vb,
                                        int f4, int pred);
    return {1'b0, 3'(cls), op, 5'(vd), 5'(va), 5'(vb), 4'(f4), 3'(pred)};
  endfunction

  // --------------------------------------------------------------------------
  // VVACS arithmetic, from the generators
  // --------------------------------------------------------------------------
  localparam int VACS_GENERATOR[3] = '{'o133, 'o171, 'o165};

  // Code bit n of the transition from state s with input u. Generator bit 6 taps
  // u and bit 6 - d taps the input d steps back, which is bit d - 1 of s.
  function automatic bit vacs_code_bit(int s, int u, int n);
    bit parity;
    parity = VACS_GENERATOR[n][6] & u[0];
    for (int d = 1; d <= 6; d++) parity ^= VACS_GENERATOR[n][6-d] & s[d-1];
    return parity;
  endfunction

  function automatic void vacs_ref(input logic [127:0] lower_reg, input logic [127:0] upper_reg,
                                   input logic [31:0] soft_bits, input int group,
                                   output logic [127:0] out_lo, output logic [127:0] out_hi,
                                   output logic [31:0] decisions);
    decisions = '0;
    for (int t = 0; t < 16; t++) begin
      int i, u, j, bm_lower, bm_upper;
      logic [15:0] lower, upper, difference, metric;
      i = t / 2;
      u = t % 2;
      j = 8 * group + i;
      bm_lower = 0;
      bm_upper = 0;
      for (int n = 0; n < 3; n++) begin
        int value;
        value = int'($signed(soft_bits[8*n+:8]));
        bm_lower += vacs_code_bit(j, u, n) ? value : -value;
        bm_upper += vacs_code_bit(j + 32, u, n) ? value : -value;
      end
      lower = lower_reg[16*i+:16] + 16'(bm_lower);
      upper = upper_reg[16*i+:16] + 16'(bm_upper);
      difference = upper - lower;
      decisions[t] = $signed(difference) > 0;
      metric = decisions[t] ? upper : lower;
      if (t < 8) out_lo[16*t+:16] = metric;
      else out_hi[16*(t-8)+:16] = metric;
    end
  endfunction

  // --------------------------------------------------------------------------
  // VFFT4 arithmetic, from the butterfly equations
  // --------------------------------------------------------------------------
  // Both outputs of the selected half on every lane, and per lane whether sat16 clamped it.
  // The mask is applied by the caller.
  function automatic void fft4_ref(input logic [127:0] x0, input logic [127:0] x1,
                                   input logic [127:0] x2, input logic [127:0] x3,
                                   input logic [3:0] f4, output logic [127:0] out_lo,
                                   output logic [127:0] out_hi, output logic [7:0] clamp);
    bit inverse;
    bit half;
    int shift;
    half    = f4[3];
    inverse = f4[2];
    shift   = int'(f4[1:0]);
    clamp   = '0;
    for (int k = 0; k < 4; k++) begin
      int a0[2], a1[2], b0[2], b1[2], rot[2], y_lo[2], y_hi[2];
      for (int part = 0; part < 2; part++) begin
        int p0, p1, p2, p3;
        p0 = int'($signed(x0[32*k+16*part+:16]));
        p1 = int'($signed(x1[32*k+16*part+:16]));
        p2 = int'($signed(x2[32*k+16*part+:16]));
        p3 = int'($signed(x3[32*k+16*part+:16]));
        a0[part] = p0 + p2;
        a1[part] = p0 - p2;
        b0[part] = p1 + p3;
        b1[part] = p1 - p3;
      end
      // -j takes (br, bi) to (bi, -br), and +j to (-bi, br)
      rot[0] = inverse ? -b1[1] : b1[1];
      rot[1] = inverse ? b1[0] : -b1[0];
      for (int part = 0; part < 2; part++) begin
        y_lo[part] = half ? a0[part] - b0[part] : a0[part] + b0[part];
        y_hi[part] = half ? a1[part] - rot[part] : a1[part] + rot[part];
      end
      for (int part = 0; part < 2; part++) begin
        int lane_index;
        int lo, hi;
        lane_index = 2 * k + part;
        lo = (shift == 0) ? y_lo[part] : (y_lo[part] + (1 << (shift - 1))) >>> shift;
        hi = (shift == 0) ? y_hi[part] : (y_hi[part] + (1 << (shift - 1))) >>> shift;
        if (lo > 32767 || lo < -32768 || hi > 32767 || hi < -32768) clamp[lane_index] = 1'b1;
        out_lo[16*lane_index+:16] = (lo > 32767) ? 16'h7FFF : (lo < -32768) ? 16'h8000 : 16'(lo);
        out_hi[16*lane_index+:16] = (hi > 32767) ? 16'h7FFF : (hi < -32768) ? 16'h8000 : 16'(hi);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // QPP engines
  // --------------------------------------------------------------------------
  localparam int QPP_LANES = 8;

  typedef struct {
    logic [31:0] base;
    logic [12:0] k;
    logic [12:0] e;
    logic [12:0] p[QPP_LANES];
    logic [12:0] h[QPP_LANES];
  } qpp_engine_t;

  function automatic bit is_qpp_op(logic [5:0] op);
    return op >= LS_VLDQ && op <= LS_QGETH;
  endfunction

  function automatic bit is_memory_op(logic [5:0] op);
    return op inside {LS_LB, LS_LBU, LS_LH, LS_LHU, LS_LW, LS_LD, LS_VLD, LS_SB, LS_SH, LS_SW,
                      LS_SD, LS_VST};
  endfunction

  // Both lane adds take the old H, and each sum is reduced once by K
  function automatic void qpp_advance(inout qpp_engine_t q);
    for (int j = 0; j < QPP_LANES; j++) begin
      int sum;
      int step;
      sum  = int'(q.p[j]) + int'(q.h[j]);
      step = int'(q.h[j]) + int'(q.e);
      if (sum >= int'(q.k)) sum -= int'(q.k);
      if (step >= int'(q.k)) step -= int'(q.k);
      q.p[j] = 13'(sum);
      q.h[j] = 13'(step);
    end
  endfunction

  // Checks of a gather or scatter on its enabled lanes. The window must lie in the bench's
  // data memory.
  function automatic void qpp_check(input qpp_engine_t q, input logic [7:0] mask, input bit store,
                                    output bit fault, output cause_e cause,
                                    output logic [31:0] tval);
    longint last;
    fault = 0;
    cause = CAUSE_NONE;
    tval  = q.base;
    if (mask == 0) return;
    if (q.base[0]) begin
      fault = 1;
      cause = CAUSE_MISALIGNED;
      return;
    end
    for (int j = 0; j < QPP_LANES; j++) begin
      bit bad;
      if (!mask[j]) continue;
      bad = q.p[j] >= q.k;
      for (int i = 0; i < j; i++) begin
        if (mask[i] && q.p[i][2:0] == q.p[j][2:0]) bad = 1;
      end
      if (bad) begin
        fault = 1;
        cause = CAUSE_QPP_FAULT;
        tval  = q.base + 32'(q.p[j]) * 8;
        return;
      end
    end
    last = longint'(q.base) + 8 * longint'(q.k) - 7;
    if (last >= DMEM_BYTES) begin
      fault = 1;
      cause = store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
    end
  endfunction

  function automatic logic [31:0] qpp_lane_address(qpp_engine_t q, int j);
    return q.base + 32'(q.p[j]) * 8;
  endfunction

  // Debug word of an engine: BASE, {E, K}, then P and H two lanes a word
  function automatic logic [31:0] qpp_debug_word(qpp_engine_t q, int index);
    if (index == 0) return q.base;
    if (index == 1) return {3'd0, q.e, 3'd0, q.k};
    if (index >= 2 && index < 6) return {3'd0, q.p[2*(index-2)+1], 3'd0, q.p[2*(index-2)]};
    if (index >= 6 && index < 10) return {3'd0, q.h[2*(index-6)+1], 3'd0, q.h[2*(index-6)]};
    return '0;
  endfunction

  function automatic void qpp_debug_write(inout qpp_engine_t q, input int index,
                                          input logic [31:0] data);
    if (index == 0) q.base = data;
    if (index == 1) begin
      q.k = data[12:0];
      q.e = data[28:16];
    end
    if (index >= 2 && index < 6) begin
      q.p[2*(index-2)]   = data[12:0];
      q.p[2*(index-2)+1] = data[28:16];
    end
    if (index >= 6 && index < 10) begin
      q.h[2*(index-6)]   = data[12:0];
      q.h[2*(index-6)+1] = data[28:16];
    end
  endfunction

  function automatic logic [127:0] qpp_lanes(logic [12:0] lanes[QPP_LANES]);
    logic [127:0] value;
    for (int j = 0; j < QPP_LANES; j++) value[16*j+:16] = {3'd0, lanes[j]};
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  typedef struct {
    bit           valid;
    bit           vec;
    bit           pair;
    int           rd;
    logic [127:0] data;
  } load_t;

  typedef struct {
    logic [31:0] pc;
    logic [31:0] next_pc;
    bit          trap;
    bit          stop;
    cause_e      cause;
    logic [31:0] epc;
    logic [31:0] tval;
    int          nsw;
    int          sw_addr[8];
    logic [31:0] sw_data[8];
    load_t       loads[2];
  } step_t;

  class isa_model;
    logic        [ 31:0] r             [        32];
    logic        [127:0] v             [        32];
    logic        [  7:0] p             [         8];
    logic        [  4:0] sticky;
    logic        [ 31:0] pc;
    logic        [  7:0] mem           [DMEM_BYTES];
    // loop state
    logic        [ 31:0] lstart        [         2];
    logic        [ 31:0] lend          [         2];
    logic        [ 31:0] lcount        [         2];
    bit                  lactive       [         2];
    bit                  lelem         [         2];
    // trap state
    logic        [ 31:0] epc;
    bit                  ie;
    bit                  pie;
    bit                  priv;
    bit                  ppriv;
    bit                  stopped;
    bit                  build_m;
    // interrupt state: CAUSE.INTERRUPT and the depth of the priority stack
    bit                  cause_int;
    int                  depth;
    bit                  trap_sets_int;
    qpp_engine_t         qpp           [         2];

    function new(bit ie_reset, bit priv_reset);
      foreach (r[i]) r[i] = '0;
      foreach (v[i]) v[i] = '0;
      foreach (p[i]) p[i] = (i == 0) ? 8'hFF : 8'h00;
      foreach (mem[i]) mem[i] = 8'(i * 7 + 3);
      sticky        = '0;
      pc            = START_PC;
      lactive       = '{0, 0};
      lelem         = '{0, 0};
      lstart        = '{0, 0};
      lend          = '{0, 0};
      lcount        = '{0, 0};
      epc           = '0;
      ie            = ie_reset;
      pie           = 1'b0;
      priv          = priv_reset;
      ppriv         = 1'b0;
      stopped       = 1'b0;
      build_m       = 1'b1;
      cause_int     = 1'b0;
      depth         = 0;
      trap_sets_int = 1'b0;
      foreach (qpp[q]) begin
        qpp[q].base = '0;
        qpp[q].k    = '0;
        qpp[q].e    = '0;
        foreach (qpp[q].p[j]) begin
          qpp[q].p[j] = '0;
          qpp[q].h[j] = '0;
        end
      end
    endfunction

    function automatic logic [7:0] tail_mask(logic [31:0] addr);
      logic [7:0] t;
      t = 8'hFF;
      for (int n = 0; n < 2; n++) begin
        if (lactive[n] && lelem[n] && lcount[n] < 8 && addr >= lstart[n] && addr < lend[n]) begin
          t &= 8'((9'd1 << lcount[n]) - 9'd1);
        end
      end
      return t;
    endfunction

    function automatic logic [31:0] loop_next(logic [31:0] fall);
      logic [31:0] step;
      for (int n = 1; n >= 0; n--) begin
        if (lactive[n] && fall == lend[n]) begin
          step = lelem[n] ? 32'd8 : 32'd1;
          if (lcount[n] > step) begin
            lcount[n] -= step;
            return lstart[n];
          end
          lcount[n]  = '0;
          lactive[n] = 1'b0;
        end
      end
      return fall;
    endfunction

    function automatic logic [15:0] lane(logic [127:0] x, int i);
      return x[16*i+:16];
    endfunction

    function automatic logic [15:0] sat16(int value, inout bit flag);
      if (value > 32767) begin
        flag = 1;
        return 16'h7FFF;
      end
      if (value < -32768) begin
        flag = 1;
        return 16'h8000;
      end
      return 16'(value);
    endfunction

    function automatic logic [31:0] sat32(longint value, inout bit flag);
      if (value > 64'sd2147483647) begin
        flag = 1;
        return 32'h7FFF_FFFF;
      end
      if (value < -64'sd2147483648) begin
        flag = 1;
        return 32'h8000_0000;
      end
      return 32'(value);
    endfunction

    // Bundle rules for the syllables the generator writes
    function automatic bit syllable_ok(logic [31:0] s, int nsyl);
      logic [5:0] op;
      op = s[27:22];
      case (s[30:28])
        3'd0: begin
          case (op)
            S_NOP: return s[21:0] == 0;
            S_ADD, S_SUB, S_AND, S_OR, S_XOR, S_SLL, S_SRL, S_SRA, S_SLT, S_SLTU, S_MIN, S_MAX,
            S_ADDS, S_SUBS, S_ADDH2S, S_ADDPK, S_MUL, S_MULH, S_MULHU, S_ADDM:
            return s[6:0] == 0;
            S_ADDI, S_ANDI, S_ORI, S_XORI, S_SLTI: return 1;
            S_SLLI, S_SRLI, S_SRAI: return s[11:5] == 0;
            S_MOVI: return 1;
            S_MOVHI: return s[16] == 0;
            S_J, S_CALL: return 1;
            S_JR, S_CALLR: return s[21:17] == 0 && s[11:0] == 0;
            6'h28, 6'h29, 6'h2A, 6'h2B, 6'h2C, 6'h2D, 6'h38, 6'h39, 6'h3A, 6'h3B, 6'h3C, 6'h3D:
            return 1;
            S_RETT, S_WFI: return s[21:0] == 0;
            S_TRAP: return s[21:12] == 0;
            S_LOOPI: return int'(s[9:0]) > nsyl;
            S_LOOPR: return int'(s[9:0]) > nsyl && s[19:17] == 0 && s[11:10] == 0;
            S_CSRR: return s[16:12] == 0 && (s[11:0] == 0 || s[11:0] == 1);
            S_CSRW: return s[21:17] == 0 && s[11:0] == 0;
            S_PAND, S_POR, S_PXOR, S_PANDN:
            return s[21:20] == 0 && s[16:15] == 0 && s[11:10] == 0 && s[6:0] == 0;
            S_PMOV: return s[21:20] == 0 && s[11:0] == 0;
            S_PGET: return s[16:15] == 0 && s[11:0] == 0;
            default: return 0;
          endcase
        end
        3'd1: begin
          int reads;
          bit store;
          bit pair;
          bit vec;
          if (is_qpp_op(op)) begin
            if (s[5:3] != 0) return 0;
            case (op)
              LS_VLDQ, LS_VSTQ: return s[16:12] == 0 && s[11:7] == 0;
              LS_QSETB: return s[21:17] == 0 && s[2:0] == 0;
              LS_QGETB: return s[16:12] == 0 && s[11:7] == 0 && s[2:0] == 0 && !s[17];
              default: return s[16:12] == 0 && s[11:7] == 0 && s[2:0] == 0;
            endcase
          end
          if (!(op inside {LS_LW, LS_LD, LS_VLD, LS_SW, LS_SD, LS_VST, LS_LB, LS_LBU, LS_LH,
                            LS_LHU, LS_SB, LS_SH})) begin
            return 0;
          end
          store = op[3];
          pair  = (op == LS_LD || op == LS_SD);
          vec   = (op == LS_VLD || op == LS_VST);
          if (s[11:10] == 2'd1 && s[4:3] != 0) return 0;
          if (pair && s[17]) return 0;
          if (!vec && s[2:0] != 0) return 0;
          if (!store && !vec && (s[21:17] == s[16:12] || (pair && (s[21:17] | 5'd1) == s[16:12])))
            return 0;
          reads = 1 + (s[11:10] == 2'd1 ? 1 : 0) + ((store && !vec) ? (pair ? 2 : 1) : 0);
          return reads <= 3;
        end
        3'd2, 3'd3: begin
          case (op)
            V_ADD, V_SUB, V_ADDS: return 1;
            V_SEL: return s[6:3] == 0;
            V_CMPEQ: return s[21:20] == 0;
            V_BCAST, V_MOV, V_RADD: return s[11:7] == 0;
            6'h20: return s[30:28] == 3'd2 && !s[17];
            6'h26: return s[30:28] == 3'd3 && !s[6];
            V0_EXTR: return s[30:28] == 3'd2 && !s[6];
            6'h30: return s[30:28] == 3'd2 && build_m;
            V0_VACS: return s[30:28] == 3'd2 && !s[17] && s[16:12] < 28 && !s[2];
            V0_FFT4: return s[30:28] == 3'd2 && !s[17] && !s[12] && !s[7];
            default: return 0;
          endcase
        end
        default: return 0;
      endcase
    endfunction

    // Registers written by one syllable, as bit sets
    function automatic void writes(logic [31:0] s, inout logic [31:0] sw, inout logic [31:0] vw,
                                   inout logic [7:0] pw, inout bit dup);
      logic [ 5:0] op;
      logic [31:0] bits_s;
      logic [31:0] bits_v;
      logic [ 7:0] bits_p;
      op     = s[27:22];
      bits_s = '0;
      bits_v = '0;
      bits_p = '0;
      case (s[30:28])
        3'd0: begin
          if (op inside {[S_ADD : S_ADDM], [S_ADDI : S_MOVHI], S_CSRR, S_PGET})
            bits_s[s[21:17]] = 1;
          if (op == S_CALL || op == S_CALLR) bits_s[31] = 1;
          if (op inside {S_PAND, S_POR, S_PXOR, S_PANDN, S_PMOV}) bits_p[s[19:17]] = 1;
        end
        3'd1: begin
          if (is_qpp_op(op)) begin
            if (op == LS_VLDQ || op == LS_QGETP || op == LS_QGETH) bits_v[s[21:17]] = 1;
            if (op == LS_QGETB) begin
              bits_s[s[21:17]]      = 1;
              bits_s[s[21:17]|5'd1] = 1;
            end
          end else begin
            bits_s[s[16:12]] = 1;
          end
          if (!is_qpp_op(op) && !op[3]) begin
            if (op == LS_VLD) begin
              bits_v[s[21:17]] = 1;
            end else begin
              if (bits_s[s[21:17]]) dup = 1;
              bits_s[s[21:17]] = 1;
              if (op == LS_LD) bits_s[s[21:17]|5'd1] = 1;
            end
          end
        end
        default: begin
          if (op == V_CMPEQ) bits_p[s[19:17]] = 1;
          else if (op == V_RADD || op == 6'h26 && s[30:28] == 3'd3) bits_s[s[21:17]] = 1;
          else if (op == V0_EXTR && s[30:28] == 3'd2) bits_s[s[21:17]] = 1;
          else if (op == 6'h20 && s[30:28] == 3'd2) begin
            bits_v[s[21:17]] = 1;
            bits_v[s[21:17]|5'd1] = 1;
          end else if (op == V0_FFT4 && s[30:28] == 3'd2) begin
            bits_v[s[21:17]] = 1;
            bits_v[s[21:17]|5'd1] = 1;
          end else if (op == V0_VACS && s[30:28] == 3'd2) begin
            bits_v[s[21:17]] = 1;
            bits_v[s[21:17]|5'd1] = 1;
            bits_s[16+s[6:3]] = 1;
          end else bits_v[s[21:17]] = 1;
        end
      endcase
      if ((sw & bits_s) != 0 || (vw & bits_v) != 0 || (pw & bits_p) != 0) dup = 1;
      sw |= bits_s;
      vw |= bits_v;
      pw |= bits_p;
    endfunction

    step_t rec;

    function automatic void enter_trap(cause_e cause, logic [31:0] tval, logic [31:0] ret,
                                       bit fault);
      rec.trap  = 1;
      rec.cause = cause;
      rec.epc   = ret;
      rec.tval  = tval;
      if (fault && !ie) begin
        stopped     = 1;
        rec.stop    = 1;
        rec.next_pc = pc;
        return;
      end
      epc         = ret;
      pie         = ie;
      ie          = 0;
      ppriv       = priv;
      priv        = 1;
      cause_int   = trap_sets_int;
      rec.next_pc = TVEC;
      pc          = TVEC;
    endfunction

    // Interrupt in place of the bundle at pc
    function automatic void interrupt(output step_t result);
      rec.trap           = 1;
      rec.stop           = 0;
      rec.nsw            = 0;
      rec.pc             = pc;
      rec.cause          = CAUSE_NONE;
      rec.epc            = pc;
      rec.tval           = pc;
      rec.loads[0].valid = 0;
      rec.loads[1].valid = 0;
      epc                = pc;
      pie                = ie;
      ie                 = 0;
      ppriv              = priv;
      priv               = 1;
      cause_int          = 1;
      depth++;
      rec.next_pc = TVEC;
      pc          = TVEC;
      result      = rec;
    endfunction

    function automatic void add_sw(int addr, logic [31:0] data);
      rec.sw_addr[rec.nsw] = addr;
      rec.sw_data[rec.nsw] = data;
      rec.nsw++;
    endfunction

    // ------------------------------------------------------------------------
    // One bundle
    // ------------------------------------------------------------------------
    function automatic void step(output step_t result);
      run_step();
      result = rec;
    endfunction

    function automatic void run_step();
      logic [31:0] syl     [5];
      int          nsyl;
      bit          no_stop;
      int n_s, n_ls, n_v0, n_v1;
      logic [31:0] s_syl, v0_syl, v1_syl;
      logic [31:0] ls_syl[2];
      bit          bad;
      bit          dup;
      logic [31:0] wr_s;
      logic [31:0] wr_v;
      logic [ 7:0] wr_p;
      logic [31:0] fall;
      logic [ 7:0] tail;

      rec.next_pc = '0;
      rec.trap  = 0;
      rec.stop  = 0;
      rec.nsw   = 0;
      rec.pc    = pc;
      rec.cause = CAUSE_NONE;
      rec.loads[0].valid = 0;
      rec.loads[1].valid = 0;

      // Fetch
      nsyl    = 5;
      no_stop = 1;
      for (int i = 0; i < 5; i++) begin
        logic [31:0] a;
        a = pc + 32'(4 * i);
        if (a >= CODE_LIMIT) begin
          enter_trap(CAUSE_FETCH_FAULT, pc, pc, 1);
          return;
        end
        syl[i] = imem[a[31:2]];
        if (syl[i][31]) begin
          nsyl    = i + 1;
          no_stop = 0;
          break;
        end
      end
      fall = pc + 32'(4 * nsyl);
      tail = tail_mask(pc);

      // Steering and bundle rules
      n_s  = 0;
      n_ls = 0;
      n_v0 = 0;
      n_v1 = 0;
      bad  = no_stop;
      dup  = 0;
      wr_s = '0;
      wr_v = '0;
      wr_p = '0;
      for (int i = 0; i < nsyl; i++) begin
        case (syl[i][30:28])
          3'd0: begin
            n_s++;
            s_syl = syl[i];
          end
          3'd1: begin
            if (n_ls < 2) ls_syl[n_ls] = syl[i];
            n_ls++;
          end
          3'd2: begin
            n_v0++;
            v0_syl = syl[i];
          end
          3'd3: begin
            n_v1++;
            v1_syl = syl[i];
          end
          default: bad = 1;
        endcase
        if (!syllable_ok(syl[i], nsyl)) bad = 1;
        writes(syl[i], wr_s, wr_v, wr_p, dup);
      end
      if (n_s > 1 || n_ls > 2 || n_v0 > 1 || n_v1 > 1 || dup) bad = 1;
      // A gather or scatter stands alone among the accesses, and engines differ
      if (n_ls == 2) begin
        bit access [2];
        bit memory [2];
        bit qpp_syl[2];
        for (int l = 0; l < 2; l++) begin
          access[l]  = ls_syl[l][27:22] inside {LS_VLDQ, LS_VSTQ};
          memory[l]  = is_memory_op(ls_syl[l][27:22]);
          qpp_syl[l] = is_qpp_op(ls_syl[l][27:22]);
        end
        if (access[0] && (access[1] || memory[1]) || access[1] && memory[0]) bad = 1;
        if (qpp_syl[0] && qpp_syl[1] && ls_syl[0][6] == ls_syl[1][6]) bad = 1;
      end
      if (bad) begin
        enter_trap(CAUSE_ILLEGAL, pc, pc, 1);
        return;
      end
      if (n_s == 1 && (s_syl[27:22] == S_RETT || s_syl[27:22] == S_WFI) && !priv) begin
        enter_trap(CAUSE_PRIVILEGED, pc, pc, 1);
        return;
      end
      if (n_s == 1 && s_syl[27:22] == S_RETT && cause_int && depth == 0) begin
        enter_trap(CAUSE_NEST_FAULT, pc, pc, 1);
        return;
      end
      execute(n_s == 1, s_syl, n_ls, ls_syl, n_v0 == 1, v0_syl, n_v1 == 1, v1_syl, fall, tail);
    endfunction

    // ------------------------------------------------------------------------
    // Execution of a legal bundle
    // ------------------------------------------------------------------------
    function automatic void execute(bit has_s, logic [31:0] s, int n_ls, logic [31:0] ls[2],
                                    bit has_v0, logic [31:0] v0s, bit has_v1, logic [31:0] v1s,
                                    logic [31:0] fall, logic [7:0] tail);
      logic        [ 31:0] nr          [32];
      logic        [127:0] nv          [32];
      logic        [  7:0] np          [ 8];
      logic        [  4:0] nsticky;
      logic        [ 31:0] next;
      bit                  redirect;
      bit                  is_trap;
      bit                  is_rett;
      bit                  setup;
      int                  setup_loop;
      bit                  setup_elem;
      logic        [ 31:0] setup_count;
      logic        [ 31:0] setup_end;
      logic        [ 31:0] new_epc;
      bit                  epc_write;
      // load-store results
      logic        [ 31:0] ls_addr     [ 2];
      logic        [ 31:0] ls_ptr      [ 2];
      bit                  ls_fault    [ 2];
      cause_e              ls_cause    [ 2];
      logic        [ 31:0] ls_tval     [ 2];
      qpp_engine_t         nqpp        [ 2];

      nr          = r;
      nv          = v;
      np          = p;
      nsticky     = sticky;
      next        = '0;
      redirect    = 0;
      is_trap     = 0;
      is_rett     = 0;
      setup       = 0;
      epc_write   = 0;
      new_epc     = epc;
      setup_loop  = 0;
      setup_elem  = 0;
      setup_count = 0;
      setup_end   = 0;
      nqpp        = qpp;

      // Load-store address checks first, a fault commits nothing
      for (int l = 0; l < n_ls; l++) begin
        logic [5:0] op;
        int         size;
        logic [7:0] m;
        int first, last;
        op = ls[l][27:22];
        if (is_qpp_op(op)) begin
          ls_fault[l] = 0;
          ls_cause[l] = CAUSE_NONE;
          ls_tval[l]  = '0;
          if (op == LS_VLDQ || op == LS_VSTQ) begin
            qpp_check(qpp[ls[l][6]], p[ls[l][2:0]] & tail, op == LS_VSTQ, ls_fault[l], ls_cause[l],
                      ls_tval[l]);
          end
          continue;
        end
        case (op)
          LS_LB, LS_LBU, LS_SB: size = 1;
          LS_LH, LS_LHU, LS_SH: size = 2;
          LS_LW, LS_SW: size = 4;
          LS_LD, LS_SD: size = 8;
          default: size = 16;
        endcase
        ls_addr[l] = r[ls[l][16:12]];
        if (ls[l][11:10] == 2'd0) begin
          ls_ptr[l] = ls_addr[l] + 32'($signed(ls[l][9:3]) * size);
        end else begin
          ls_ptr[l] = ls_addr[l] + r[ls[l][9:5]];
        end
        m = (size == 16) ? (p[ls[l][2:0]] & tail) : 8'hFF;
        ls_fault[l] = 0;
        ls_cause[l] = CAUSE_NONE;
        first = 0;
        last = 15;
        while (first < 8 && !m[first]) first++;
        while (last > 0 && !m[last/2]) last -= 2;
        if (size == 16 && m == 0) begin
        end else if ((ls_addr[l] % 32'(size == 16 ? 2 : size)) != 0) begin
          ls_fault[l] = 1;
          ls_cause[l] = CAUSE_MISALIGNED;
        end else if (op[3] && ls_addr[l] == EPC_ADDR && op == LS_SW) begin
          if (!priv) begin
            ls_fault[l] = 1;
            ls_cause[l] = CAUSE_PRIVILEGED;
          end
        end else if (ls_addr[l] >= DMEM_BYTES ||
                     ls_addr[l] + 32'(size == 16 ? 16 : size) > DMEM_BYTES) begin
          ls_fault[l] = 1;
          ls_cause[l] = op[3] ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
        end
        ls_tval[l] = ls_addr[l];
      end
      begin
        int best;
        int rank [2];
        best = -1;
        for (int l = 0; l < n_ls; l++) begin
          case (ls_cause[l])
            CAUSE_PRIVILEGED: rank[l] = 0;
            CAUSE_MISALIGNED: rank[l] = 1;
            CAUSE_QPP_FAULT:  rank[l] = 2;
            CAUSE_LOAD_FAULT: rank[l] = 3;
            default:          rank[l] = 4;
          endcase
          if (ls_fault[l] && (best < 0 || rank[l] < rank[best])) best = l;
        end
        if (best >= 0) begin
          enter_trap(ls_cause[best], (ls_cause[best] == CAUSE_PRIVILEGED) ? pc : ls_tval[best], pc,
                     1);
          return;
        end
      end

      // Scalar slot
      if (has_s) begin
        logic [5:0] op;
        logic [31:0] a, b, res;
        logic [31:0] imm;
        bit w, flag;
        int rd;
        op   = s[27:22];
        rd   = s[21:17];
        a    = r[s[16:12]];
        b    = r[s[11:7]];
        imm  = {{20{s[11]}}, s[11:0]};
        w    = 1;
        flag = 0;
        res  = '0;
        case (op)
          S_NOP:   w = 0;
          S_ADD:   res = a + b;
          S_SUB:   res = a - b;
          S_AND:   res = a & b;
          S_OR:    res = a | b;
          S_XOR:   res = a ^ b;
          S_SLL:   res = a << b[4:0];
          S_SRL:   res = a >> b[4:0];
          S_SRA:   res = 32'($signed(a) >>> b[4:0]);
          S_SLT:   res = ($signed(a) < $signed(b)) ? 1 : 0;
          S_SLTU:  res = (a < b) ? 1 : 0;
          S_MIN:   res = ($signed(a) < $signed(b)) ? a : b;
          S_MAX:   res = ($signed(a) > $signed(b)) ? a : b;
          S_ADDS:  res = sat32(longint'($signed(a)) + longint'($signed(b)), flag);
          S_SUBS:  res = sat32(longint'($signed(a)) - longint'($signed(b)), flag);
          S_ADDH2S: begin
            res[15:0]  = sat16(int'($signed(a[15:0])) + int'($signed(b[15:0])), flag);
            res[31:16] = sat16(int'($signed(a[31:16])) + int'($signed(b[31:16])), flag);
          end
          S_ADDPK: begin
            res[15:0]  = sat16(int'($signed(a[15:0])) + int'($signed(b[15:0])), flag);
            res[31:16] = a[31:16];
          end
          S_MUL:   res = 32'(longint'(a) * longint'(b));
          S_MULH:  res = 32'((longint'($signed(a)) * longint'($signed(b))) >>> 32);
          S_MULHU: res = 32'((64'(a) * 64'(b)) >> 32);
          S_ADDM: begin
            logic [31:0] t;
            t   = a + {16'd0, b[15:0]};
            res = (t >= {16'd0, b[31:16]}) ? t - {16'd0, b[31:16]} : t;
          end
          S_ADDI:  res = a + imm;
          S_ANDI:  res = a & imm;
          S_ORI:   res = a | imm;
          S_XORI:  res = a ^ imm;
          S_SLLI:  res = a << s[4:0];
          S_SRLI:  res = a >> s[4:0];
          S_SRAI:  res = 32'($signed(a) >>> s[4:0]);
          S_SLTI:  res = ($signed(a) < $signed(imm)) ? 1 : 0;
          S_MOVI:  res = {{15{s[16]}}, s[16:0]};
          S_MOVHI: res = {s[15:0], r[rd][15:0]};
          S_J, S_CALL: begin
            redirect = 1;
            next     = pc + {{8{s[21]}}, s[21:0], 2'b00};
            w        = (op == S_CALL);
            rd       = 31;
            res      = fall;
          end
          S_JR, S_CALLR: begin
            redirect = 1;
            next     = {a[31:2], 2'b00};
            w        = (op == S_CALLR);
            rd       = 31;
            res      = fall;
          end
          S_RETT: begin
            w       = 0;
            is_rett = 1;
          end
          S_WFI:   w = 0;
          S_TRAP: begin
            w       = 0;
            is_trap = 1;
          end
          S_LOOPI, S_LOOPR: begin
            w           = 0;
            setup       = 1;
            setup_loop  = s[21];
            setup_elem  = s[20];
            setup_count = (op == S_LOOPI) ? 32'(s[19:10]) : a;
            setup_end   = pc + 32'(s[9:0]) * 4;
          end
          S_CSRR:  res = (s[11:0] == 0) ? 32'(sticky) : 32'hDEAD_BEEF;
          S_CSRW: begin
            w       = 0;
            nsticky = a[4:0];
          end
          S_PAND, S_POR, S_PXOR, S_PANDN, S_PMOV: begin
            logic [7:0] pa, pb, pr;
            w  = 0;
            pa = p[s[14:12]];
            pb = p[s[9:7]];
            case (op)
              S_PAND:  pr = pa & pb;
              S_POR:   pr = pa | pb;
              S_PXOR:  pr = pa ^ pb;
              S_PANDN: pr = pa & ~pb;
              default: pr = a[7:0];
            endcase
            if (s[19:17] != 0) np[s[19:17]] = pr;
          end
          S_PGET:  res = {24'd0, p[s[14:12]]};
          default: begin
            // branches
            logic [31:0] x, y;
            bit c;
            w = 0;
            x = r[s[21:17]];
            y = r[s[16:12]];
            case (op[2:0])
              3'd0: c = (x == y);
              3'd1: c = (x != y);
              3'd2: c = $signed(x) < $signed(y);
              3'd3: c = $signed(x) >= $signed(y);
              3'd4: c = x < y;
              default: c = x >= y;
            endcase
            if (c) begin
              redirect = 1;
              next     = pc + {{18{s[11]}}, s[11:0], 2'b00};
            end
          end
        endcase
        if (flag) nsticky[STK_SCALAR] = 1;
        if (w) begin
          nr[rd] = res;
          add_sw(rd, res);
        end
      end

      // Vector slots
      for (int k = 0; k < 2; k++) begin
        logic [31:0] vs;
        logic [ 5:0] op;
        logic [127:0] va, vb, vd, vd1, out, out1;
        logic [7:0] pr, m;
        bit flag;
        int vdn;
        if ((k == 0 && !has_v0) || (k == 1 && !has_v1)) continue;
        vs   = (k == 0) ? v0s : v1s;
        op   = vs[27:22];
        vdn  = vs[21:17];
        va   = v[vs[16:12]];
        vb   = v[vs[11:7]];
        vd   = v[vdn];
        vd1  = v[vdn|1];
        pr   = p[vs[2:0]];
        m    = pr & tail;
        out  = vd;
        out1 = vd1;
        flag = 0;
        case (op)
          V_ADD, V_SUB, V_ADDS, V_MOV, V_BCAST: begin
            for (int i = 0; i < 8; i++) begin
              int x, y;
              x = int'($signed(lane(va, i)));
              y = int'($signed(lane(vb, i)));
              if (m[i]) begin
                case (op)
                  V_ADD:   out[16*i+:16] = 16'(x + y);
                  V_SUB:   out[16*i+:16] = 16'(x - y);
                  V_ADDS:  out[16*i+:16] = sat16(x + y, flag);
                  V_MOV:   out[16*i+:16] = 16'(x);
                  default: out[16*i+:16] = r[vs[16:12]][15:0];
                endcase
              end
            end
            nv[vdn] = out;
            if (flag) nsticky[STK_VALU] = 1;
          end
          V_SEL: begin
            for (int i = 0; i < 8; i++) begin
              if (tail[i]) out[16*i+:16] = pr[i] ? lane(va, i) : lane(vb, i);
            end
            nv[vdn] = out;
          end
          V_CMPEQ: begin
            logic [7:0] pd;
            for (int i = 0; i < 8; i++) pd[i] = m[i] && (lane(va, i) == lane(vb, i));
            if (vdn[2:0] != 0) np[vdn[2:0]] = pd;
          end
          V_RADD: begin
            logic [31:0] sum;
            sum = 0;
            for (int i = 0; i < 8; i++) if (m[i]) sum += {{16{va[16*i+15]}}, lane(va, i)};
            nr[vdn] = sum;
            add_sw(vdn, sum);
          end
          6'h20: begin
            // VMUL
            for (int i = 0; i < 8; i++) begin
              if (m[i]) begin
                logic [31:0] prod;
                prod = 32'(int'($signed(lane(va, i))) * int'($signed(lane(vb, i))));
                if (i < 4) out[32*i+:32] = prod;
                else out1[32*(i-4)+:32] = prod;
              end
            end
            nv[vdn]   = out;
            nv[vdn|1] = out1;
          end
          V0_VACS: begin
            // Every lane is written, whatever the predicates and the tail
            logic [31:0] decisions;
            vacs_ref(va, v[vs[16:12]+4], r[vs[11:7]], vs[1:0], out, out1, decisions);
            nv[vdn]   = out;
            nv[vdn|1] = out1;
            nr[16+vs[6:3]] = decisions;
            add_sw(16 + vs[6:3], decisions);
          end
          V0_FFT4: begin
            // Lane i of both destinations follows mask bit i, and the flag only enabled lanes
            logic [127:0] y_lo, y_hi;
            logic [7:0] clamp;
            fft4_ref(va, v[vs[16:12]|5'd1], vb, v[vs[11:7]|5'd1], vs[6:3], y_lo, y_hi, clamp);
            for (int i = 0; i < 8; i++) begin
              if (m[i]) begin
                out[16*i+:16]  = y_lo[16*i+:16];
                out1[16*i+:16] = y_hi[16*i+:16];
              end
            end
            nv[vdn]   = out;
            nv[vdn|1] = out1;
            if ((clamp & m) != 0) nsticky[STK_VALU] = 1;
          end
          default: begin
            // VEXTR
            int lane_index;
            lane_index = vs[5:3];
            if (m[lane_index]) begin
              nr[vdn] = {{16{va[16*lane_index+15]}}, lane(va, lane_index)};
              add_sw(vdn, nr[vdn]);
            end
          end
        endcase
      end

      // Load-store: loads read before stores write
      for (int l = 0; l < n_ls; l++) begin
        logic [  5:0] op;
        logic [127:0] data;
        logic [  7:0] m;
        op = ls[l][27:22];
        m  = p[ls[l][2:0]] & tail;
        if (is_qpp_op(op)) begin
          qpp_engine_t q;
          int          rd;
          q = qpp[ls[l][6]];
          rd = ls[l][21:17];
          rec.loads[l].rd = rd;
          case (op)
            LS_VLDQ: begin
              data = v[rd];
              for (int j = 0; j < QPP_LANES; j++) begin
                if (m[j]) begin
                  logic [31:0] a;
                  a = qpp_lane_address(q, j);
                  data[16*j+:16] = {mem[a+1], mem[a]};
                end
              end
            end
            LS_QGETB: data = {64'd0, 3'd0, q.e, 3'd0, q.k, q.base};
            LS_QGETP: data = qpp_lanes(q.p);
            LS_QGETH: data = qpp_lanes(q.h);
            default:  data = '0;
          endcase
          if (op inside {LS_VLDQ, LS_QGETB, LS_QGETP, LS_QGETH}) begin
            rec.loads[l].valid = 1;
            rec.loads[l].vec   = (op != LS_QGETB);
            rec.loads[l].pair  = (op == LS_QGETB);
            rec.loads[l].data  = data;
            if (op == LS_QGETB) begin
              nr[rd]   = data[31:0];
              nr[rd|1] = data[63:32];
            end else begin
              nv[rd] = data;
            end
          end
          continue;
        end
        nr[ls[l][16:12]] = ls_ptr[l];
        add_sw(ls[l][16:12], ls_ptr[l]);
        if (!op[3]) begin
          data = '0;
          if (op == LS_VLD) begin
            data = v[ls[l][21:17]];
            for (int i = 0; i < 8; i++) begin
              if (m[i]) data[16*i+:16] = {mem[ls_addr[l]+2*i+1], mem[ls_addr[l]+2*i]};
            end
          end else begin
            int size;
            size = (op == LS_LD) ? 8 : 4;
            for (int b = 0; b < size; b++) data[8*b+:8] = mem[ls_addr[l]+b];
          end
          rec.loads[l].valid = 1;
          rec.loads[l].vec   = (op == LS_VLD);
          rec.loads[l].pair  = (op == LS_LD);
          rec.loads[l].rd    = ls[l][21:17];
          rec.loads[l].data  = data;
          if (op == LS_VLD) begin
            nv[ls[l][21:17]] = data;
          end else begin
            nr[ls[l][21:17]] = data[31:0];
            if (op == LS_LD) nr[ls[l][21:17]|1] = data[63:32];
          end
        end
      end
      for (int l = 0; l < n_ls; l++) begin
        logic [5:0] op;
        logic [7:0] m;
        op = ls[l][27:22];
        m  = p[ls[l][2:0]] & tail;
        if (is_qpp_op(op)) begin
          int q;
          q = ls[l][6];
          case (op)
            LS_VSTQ: begin
              for (int j = 0; j < QPP_LANES; j++) begin
                if (m[j]) begin
                  logic [31:0] a;
                  a        = qpp_lane_address(qpp[q], j);
                  mem[a]   = v[ls[l][21:17]][16*j+:8];
                  mem[a+1] = v[ls[l][21:17]][16*j+8+:8];
                end
              end
            end
            LS_QSETB: begin
              nqpp[q].base = r[ls[l][16:12]];
              nqpp[q].k    = r[ls[l][11:7]][12:0];
              nqpp[q].e    = r[ls[l][11:7]][28:16];
            end
            LS_QSETP: foreach (nqpp[q].p[j]) nqpp[q].p[j] = v[ls[l][21:17]][16*j+:13];
            LS_QSETH: foreach (nqpp[q].h[j]) nqpp[q].h[j] = v[ls[l][21:17]][16*j+:13];
            default:  ;
          endcase
          if (op == LS_VLDQ || op == LS_VSTQ) qpp_advance(nqpp[q]);
        end else if (op[3]) begin
          if (ls_addr[l] == EPC_ADDR) begin
            epc_write = 1;
            new_epc   = r[ls[l][21:17]];
          end else if (op == LS_VST) begin
            for (int i = 0; i < 8; i++) begin
              if (m[i]) begin
                mem[ls_addr[l]+2*i]   = v[ls[l][21:17]][16*i+:8];
                mem[ls_addr[l]+2*i+1] = v[ls[l][21:17]][16*i+8+:8];
              end
            end
          end else begin
            logic [63:0] d;
            int size;
            size = (op == LS_SD) ? 8 : 4;
            d = {r[ls[l][21:17]|1], r[ls[l][21:17]]};
            for (int b = 0; b < size; b++) mem[ls_addr[l]+b] = d[8*b+:8];
          end
        end
      end

      // Commit
      r      = nr;
      v      = nv;
      p      = np;
      p[0]   = 8'hFF;
      sticky = nsticky;
      qpp    = nqpp;
      if (epc_write) epc = new_epc;

      if (is_rett) begin
        next = epc;
        priv = ppriv;
        ie   = pie;
        if (cause_int) depth--;
      end else if (is_trap) begin
        rec.trap  = 1;
        rec.cause = CAUSE_TRAP;
        rec.epc   = fall;
        rec.tval  = {{20{s[11]}}, s[11:0]};
        epc       = fall;
        pie       = ie;
        ie        = 0;
        ppriv     = priv;
        priv      = 1;
        cause_int = trap_sets_int;
        next      = TVEC;
      end else
      if (redirect) begin
      end else if (setup) begin
        lstart[setup_loop]  = fall;
        lend[setup_loop]    = setup_end;
        lelem[setup_loop]   = setup_elem;
        lcount[setup_loop]  = setup_count;
        lactive[setup_loop] = (setup_count != 0);
        next                = (setup_count != 0) ? fall : setup_end;
      end else begin
        next = loop_next(fall);
      end
      rec.next_pc = next;
      pc          = next;
    endfunction

  endclass

endpackage

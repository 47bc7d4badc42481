// ============================================================================
// cas_lsu_tb_pkg.sv : reference model of the load-store slots and MPU
// ============================================================================
package cas_lsu_tb_pkg;
  import cas_pkg::*;

  localparam int unsigned DTCM_BYTES = 32'h0002_0000;
  localparam int unsigned LOOP_WORDS = 8;

  // --------------------------------------------------------------------------
  // One load-store syllable as the bench issues it
  // --------------------------------------------------------------------------
  typedef struct {
    bit         valid;
    bit [5:0]   opcode;
    bit [4:0]   rt;
    bit [1:0]   amode;
    bit [6:0]   imm7;
    bit         cimm;
    bit [31:0]  base;
    bit [31:0]  desc;
    bit [31:0]  inc;
    bit [63:0]  sdata;
    bit [127:0] vdata;
    bit [7:0]   mask;
    bit         q;
  } syl_t;

  typedef enum {
    BUNDLE_NORMAL,
    BUNDLE_RETT,
    BUNDLE_TRAP
  } bundle_kind_e;

  typedef struct {
    bundle_kind_e kind;
    bit [31:0]    pc;
    syl_t         slot[2];
    bit           directed;
    cause_e       expect_cause;
  } bundle_t;

  typedef struct {
    bit [4:0]   rd;
    bit         vec;
    bit         pair;
    bit [127:0] data;
  } wb_exp_t;

  // --------------------------------------------------------------------------
  // Opcode facts, written from the instruction set tables
  // --------------------------------------------------------------------------
  function automatic int unsigned op_size(bit [5:0] opcode);
    case (opcode)
      LS_LB, LS_LBU, LS_SB: return 1;
      LS_LH, LS_LHU, LS_SH: return 2;
      LS_LW, LS_SW:         return 4;
      LS_LD, LS_SD:         return 8;
      default:              return 16;
    endcase
  endfunction

  function automatic bit op_store(bit [5:0] opcode);
    return opcode inside {LS_SB, LS_SH, LS_SW, LS_SD, LS_VST};
  endfunction

  function automatic bit op_vec(bit [5:0] opcode);
    return opcode inside {LS_VLD, LS_VST};
  endfunction

  function automatic bit op_pair(bit [5:0] opcode);
    return opcode inside {LS_LD, LS_SD};
  endfunction

  function automatic bit op_qpp(bit [5:0] opcode);
    return opcode inside {LS_VLDQ, LS_VSTQ, LS_QSETB, LS_QSETP, LS_QSETH, LS_QGETB, LS_QGETP,
                          LS_QGETH};
  endfunction

  function automatic bit op_qpp_access(bit [5:0] opcode);
    return opcode inside {LS_VLDQ, LS_VSTQ};
  endfunction

  function automatic int unsigned op_align(bit [5:0] opcode);
    return op_vec(opcode) ? 2 : op_size(opcode);
  endfunction

  function automatic bit [31:0] sext(bit [31:0] value, int unsigned bits);
    bit [31:0] result;
    result = value;
    for (int i = bits; i < 32; i++) result[i] = value[bits-1];
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // New base register
  // --------------------------------------------------------------------------
  function automatic bit [15:0] rev16(bit [15:0] value);
    bit [15:0] result;
    for (int i = 0; i < 16; i++) result[i] = value[15-i];
    return result;
  endfunction

  function automatic bit [31:0] new_base(syl_t syl);
    bit [31:0] size;
    bit [31:0] step;
    bit [31:0] next;
    bit [31:0] start;
    bit [31:0] length;
    size = op_size(syl.opcode);
    case (syl.amode)
      2'd0: return syl.base + sext(32'(syl.imm7), 7) * size;
      2'd1: return syl.base + syl.inc;
      2'd2: begin
        step   = syl.cimm ? sext(32'(syl.imm7[6:2]), 5) * size : syl.inc;
        next   = syl.base + step;
        start  = {syl.base[31:16], syl.desc[15:0]};
        length = {16'h0, syl.desc[31:16]};
        if (next >= start + length) return next - length;
        if (next < start) return next + length;
        return next;
      end
      default: return {syl.base[31:16], rev16(rev16(syl.base[15:0]) + rev16(syl.inc[15:0]))};
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Bytes the syllable touches, offsets from the base
  // --------------------------------------------------------------------------
  function automatic bit [15:0] touched(syl_t syl);
    bit [15:0] bytes;
    bytes = '0;
    if (op_vec(syl.opcode)) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (syl.mask[lane]) bytes[2*lane+:2] = 2'b11;
      end
    end else begin
      for (int n = 0; n < op_size(syl.opcode); n++) bytes[n] = 1'b1;
    end
    return bytes;
  endfunction

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  class ref_model;
    byte unsigned        mem        [DTCM_BYTES];
    bit           [31:0] loop_reg   [LOOP_WORDS];

    bit                  mpu_enable;
    bit                  mpu_lock;
    bit           [15:0] rgn_en;
    bit           [25:0] rgn_first  [        16];
    bit           [25:0] rgn_last   [        16];
    bit           [ 2:0] rgn_sup    [        16];
    bit           [23:0] rgn_user   [        16];

    bit           [31:0] epc;
    bit           [31:0] cause;
    bit           [31:0] tval;
    bit                  ie;
    bit                  pie;
    bit                  priv;
    bit                  ppriv;
    bit           [ 2:0] pdomain;
    bit           [31:0] tvec;
    bit           [ 2:0] domain;
    bit           [31:0] scratch;

    int unsigned         dtcm_size;

    // QPP engines, as the instruction set defines them
    bit           [31:0] q_base     [         2];
    bit           [12:0] q_k        [         2];
    bit           [12:0] q_e        [         2];
    bit           [12:0] q_p        [2][       8];
    bit           [12:0] q_h        [2][       8];

    function new(int unsigned size);
      priv      = 1'b1;
      dtcm_size = size;
    endfunction

    // A byte is allowed when some enabled region holding it grants the access
    function automatic bit byte_allowed(bit [31:0] addr, int access, bit as_priv, bit [2:0] dom);
      if (!mpu_enable) return 1'b1;
      for (int r = 0; r < 16; r++) begin
        bit [2:0] rights;
        rights = as_priv ? rgn_sup[r] : rgn_user[r][3*dom+:3];
        if (rgn_en[r] && addr[31:6] >= rgn_first[r] && addr[31:6] <= rgn_last[r] &&
            rights[access]) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function automatic bit range_allowed(bit [31:0] first, bit [31:0] last, int access, bit as_priv,
                                         bit [2:0] dom);
      if (!mpu_enable) return 1'b1;
      if (last < first) return 1'b0;
      for (bit [32:0] a = 33'(first); a <= 33'(last); a++) begin
        if (!byte_allowed(a[31:0], access, as_priv, dom)) return 1'b0;
      end
      return 1'b1;
    endfunction

    // One region that holds both ends and grants the access
    function automatic bit window_allowed(bit [31:0] first, bit [31:0] last, int access);
      if (!mpu_enable) return 1'b1;
      for (int r = 0; r < 16; r++) begin
        bit [2:0] rights;
        rights = priv ? rgn_sup[r] : rgn_user[r][3*domain+:3];
        if (rgn_en[r] && rights[access] && first[31:6] >= rgn_first[r] &&
            first[31:6] <= rgn_last[r] && last[31:6] >= rgn_first[r] && last[31:6] <= rgn_last[r])
        begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // ------------------------------------------------------------------------
    // QPP engines
    // ------------------------------------------------------------------------
    function automatic bit [31:0] lane_address(bit q, int lane);
      return q_base[q] + 32'(q_p[q][lane]) * 8;
    endfunction

    function automatic bit [12:0] wrap_add(bit [12:0] a, bit [12:0] b, bit [12:0] k);
      bit [13:0] sum;
      sum = 14'(a) + 14'(b);
      return (sum >= 14'(k)) ? 13'(sum - 14'(k)) : 13'(sum);
    endfunction

    function automatic void qpp_advance(bit q);
      for (int lane = 0; lane < 8; lane++) begin
        q_p[q][lane] = wrap_add(q_p[q][lane], q_h[q][lane], q_k[q]);
        q_h[q][lane] = wrap_add(q_h[q][lane], q_e[q], q_k[q]);
      end
    endfunction

    function automatic cause_e qpp_check(syl_t syl, output bit to_dtcm, output bit [31:0] value);
      bit [32:0] last;
      bit        store;
      bit        seen   [8];
      to_dtcm = 1'b0;
      value   = q_base[syl.q];
      store   = syl.opcode == LS_VSTQ;
      if (!op_qpp_access(syl.opcode) || syl.mask == 0) return CAUSE_NONE;
      if (q_base[syl.q][0]) return CAUSE_MISALIGNED;
      foreach (seen[r]) seen[r] = 1'b0;
      for (int lane = 0; lane < 8; lane++) begin
        if (!syl.mask[lane]) continue;
        if (q_p[syl.q][lane] >= q_k[syl.q] || seen[q_p[syl.q][lane]%8]) begin
          value = lane_address(syl.q, lane);
          return CAUSE_QPP_FAULT;
        end
        seen[q_p[syl.q][lane]%8] = 1'b1;
      end
      last = 33'(q_base[syl.q]) + 33'(q_k[syl.q]) * 8 - 7;
      if (!(q_base[syl.q] < dtcm_size && last < 33'(dtcm_size))) begin
        return store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
      end
      to_dtcm = 1'b1;
      if (!window_allowed(q_base[syl.q], last[31:0], store ? 1 : 0)) begin
        return store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
      end
      return CAUSE_NONE;
    endfunction

    function automatic void qpp_commit(syl_t syl, ref wb_exp_t expected[$]);
      wb_exp_t wb;
      bit      q;
      q       = syl.q;
      wb.rd   = syl.rt;
      wb.vec  = 1'b1;
      wb.pair = 1'b0;
      wb.data = '0;
      case (syl.opcode)
        LS_VLDQ: begin
          if (syl.mask != 0) begin
            for (int lane = 0; lane < 8; lane++) begin
              bit [31:0] addr;
              addr = lane_address(q, lane);
              wb.data[16*lane+:16] = syl.mask[lane] ? {mem[addr+1], mem[addr]} :
                  syl.vdata[16*lane+:16];
            end
            expected.push_back(wb);
          end
          qpp_advance(q);
        end
        LS_VSTQ: begin
          for (int lane = 0; lane < 8; lane++) begin
            bit [31:0] addr;
            addr = lane_address(q, lane);
            if (syl.mask[lane]) {mem[addr+1], mem[addr]} = syl.vdata[16*lane+:16];
          end
          qpp_advance(q);
        end
        LS_QSETB: begin
          q_base[q] = syl.base;
          q_k[q]    = syl.desc[12:0];
          q_e[q]    = syl.desc[28:16];
        end
        LS_QSETP: for (int lane = 0; lane < 8; lane++) q_p[q][lane] = syl.vdata[16*lane+:13];
        LS_QSETH: for (int lane = 0; lane < 8; lane++) q_h[q][lane] = syl.vdata[16*lane+:13];
        LS_QGETB: begin
          wb.vec  = 1'b0;
          wb.pair = 1'b1;
          wb.data = {64'b0, 3'b0, q_e[q], 3'b0, q_k[q], q_base[q]};
          expected.push_back(wb);
        end
        default: begin
          for (int lane = 0; lane < 8; lane++) begin
            wb.data[16*lane+:16] = 16'((syl.opcode == LS_QGETP) ? q_p[q][lane] : q_h[q][lane]);
          end
          expected.push_back(wb);
        end
      endcase
    endfunction

    function automatic bit [31:0] qpp_debug_read(bit [4:0] index);
      bit q;
      int pair;
      q = index[4];
      if (index[3:0] == 0) return q_base[q];
      if (index[3:0] == 1) return {3'b0, q_e[q], 3'b0, q_k[q]};
      if (index[3:0] < 6) begin
        pair = int'(index[3:0]) - 2;
        return {3'b0, q_p[q][2*pair+1], 3'b0, q_p[q][2*pair]};
      end
      if (index[3:0] < 10) begin
        pair = int'(index[3:0]) - 6;
        return {3'b0, q_h[q][2*pair+1], 3'b0, q_h[q][2*pair]};
      end
      return '0;
    endfunction

    function automatic void qpp_debug_write(bit [4:0] index, bit [31:0] data);
      bit q;
      int pair;
      q = index[4];
      if (index[3:0] == 0) begin
        q_base[q] = data;
      end else if (index[3:0] == 1) begin
        q_k[q] = data[12:0];
        q_e[q] = data[28:16];
      end else if (index[3:0] < 6) begin
        pair = int'(index[3:0]) - 2;
        q_p[q][2*pair]   = data[12:0];
        q_p[q][2*pair+1] = data[28:16];
      end else if (index[3:0] < 10) begin
        pair = int'(index[3:0]) - 6;
        q_h[q][2*pair]   = data[12:0];
        q_h[q][2*pair+1] = data[28:16];
      end
    endfunction

    // ------------------------------------------------------------------------
    // Control registers
    // ------------------------------------------------------------------------
    function automatic bit ctrl_mapped(bit [15:0] offset);
      case (offset[15:12])
        4'h3:    return offset[11:0] < 12'(4 * LOOP_WORDS);
        4'h4:    return offset[11:0] == 12'h000 || offset[11:8] == 4'h1;
        4'h5:    return offset[11:0] <= 12'h018;
        default: return 1'b0;
      endcase
    endfunction

    function automatic bit [31:0] ctrl_read(bit [15:0] offset);
      int r;
      r = int'(offset[7:4]);
      case (offset[15:12])
        4'h3: return loop_reg[offset[4:2]];
        4'h4: begin
          if (offset[11:0] == 12'h000) return {30'b0, mpu_lock, mpu_enable};
          case (offset[3:2])
            2'd0:    return {rgn_first[r], 5'b0, rgn_en[r]};
            2'd1:    return {rgn_last[r], 6'b0};
            2'd2:    return {29'b0, rgn_sup[r]};
            default: return {8'b0, rgn_user[r]};
          endcase
        end
        default: begin
          case (offset[11:0])
            12'h000: return epc;
            12'h004: return cause;
            12'h008: return tval;
            12'h00C: return {21'b0, pdomain, 4'b0, ppriv, priv, pie, ie};
            12'h010: return tvec;
            12'h014: return {29'b0, domain};
            default: return scratch;
          endcase
        end
      endcase
    endfunction

    function automatic void ctrl_write(bit [15:0] offset, bit [31:0] data);
      int r;
      r = int'(offset[7:4]);
      case (offset[15:12])
        4'h3: loop_reg[offset[4:2]] = data;
        4'h4: begin
          if (offset[11:0] == 12'h000) begin
            mpu_enable = data[0];
            mpu_lock   = mpu_lock | data[1];
          end else begin
            case (offset[3:2])
              2'd0: begin
                rgn_first[r] = data[31:6];
                rgn_en[r]    = data[0];
              end
              2'd1:    rgn_last[r] = data[31:6];
              2'd2:    rgn_sup[r] = data[2:0];
              default: rgn_user[r] = data[23:0];
            endcase
          end
        end
        default: begin
          case (offset[11:0])
            12'h000: epc = {data[31:2], 2'b00};
            12'h004: cause = {data[31], 26'b0, data[4:0]};
            12'h008: tval = data;
            12'h00C: begin
              ie      = data[0];
              pie     = data[1];
              ppriv   = data[3];
              pdomain = data[10:8];
            end
            12'h010: tvec = {data[31:2], 2'b00};
            12'h014: domain = data[2:0];
            default: scratch = data;
          endcase
        end
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Address checks of one syllable, cause or CAUSE_NONE
    // ------------------------------------------------------------------------
    function automatic cause_e check(syl_t syl, output bit to_dtcm, output bit to_ctrl,
                                     output bit [31:0] value);
      bit [15:0] bytes;
      bit [31:0] first;
      bit [31:0] last;
      bit        found;
      bit        store;
      to_dtcm = 1'b0;
      to_ctrl = 1'b0;
      value   = syl.base;
      if (!syl.valid) return CAUSE_NONE;
      if (op_qpp(syl.opcode)) return qpp_check(syl, to_dtcm, value);
      bytes = touched(syl);
      if (bytes == 0) return CAUSE_NONE;
      if (syl.base % op_align(syl.opcode) != 0) return CAUSE_MISALIGNED;
      store = op_store(syl.opcode);
      found = 1'b0;
      for (int n = 0; n < 16; n++) begin
        if (bytes[n]) begin
          if (!found) first = syl.base + n;
          last  = syl.base + n;
          found = 1'b1;
        end
      end
      if (first < dtcm_size && last < dtcm_size && last >= first) begin
        to_dtcm = 1'b1;
        for (int n = 0; n < 16; n++) begin
          if (bytes[n] && !byte_allowed(syl.base + n, store ? 1 : 0, priv, domain)) begin
            return store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
          end
        end
        return CAUSE_NONE;
      end
      if ((syl.opcode == LS_LW || syl.opcode == LS_SW) && syl.base[31:16] == 16'h000F) begin
        to_ctrl = 1'b1;
        if (!priv && syl.base[15:12] != 4'h3) return CAUSE_PRIVILEGED;
        return CAUSE_NONE;
      end
      return store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
    endfunction

    // Bundle result: the first cause in priority order, LS0 before LS1
    function automatic cause_e bundle_check(bundle_t bundle, output bit [31:0] fault_tval);
      cause_e        cause_of[2];
      bit            dtcm_of [2];
      bit            ctrl_of [2];
      bit     [31:0] value_of[2];
      cause_e        order   [7];
      for (int s = 0; s < 2; s++) begin
        cause_of[s] = check(bundle.slot[s], dtcm_of[s], ctrl_of[s], value_of[s]);
      end
      for (int s = 0; s < 2; s++) begin
        if (cause_of[s] == CAUSE_NONE && ctrl_of[s]) begin
          if (ctrl_of[1-s] && cause_of[1-s] inside {CAUSE_NONE, CAUSE_PRIVILEGED}) begin
            cause_of[s] = CAUSE_MMIO_FAULT;
          end else if (!ctrl_mapped(bundle.slot[s].base[15:0])) begin
            cause_of[s] = CAUSE_MMIO_FAULT;
          end else if (op_store(
                  bundle.slot[s].opcode
              ) && bundle.slot[s].base[15:12] == 4'h4 && dtcm_of[1-s]) begin
            cause_of[s] = CAUSE_MPU_CONFLICT;
          end
        end
      end
      order = '{
          CAUSE_PRIVILEGED,
          CAUSE_MISALIGNED,
          CAUSE_QPP_FAULT,
          CAUSE_LOAD_FAULT,
          CAUSE_STORE_FAULT,
          CAUSE_MMIO_FAULT,
          CAUSE_MPU_CONFLICT
      };
      fault_tval = '0;
      foreach (order[i]) begin
        for (int s = 0; s < 2; s++) begin
          if (cause_of[s] == order[i]) begin
            fault_tval = value_of[s];
            return order[i];
          end
        end
      end
      return CAUSE_NONE;
    endfunction

    // ------------------------------------------------------------------------
    // Commit of a bundle without fault
    // ------------------------------------------------------------------------
    function automatic void commit(bundle_t bundle, ref wb_exp_t expected[2][$]);
      bit dtcm_of;
      bit ctrl_of;
      bit [31:0] unused_value;
      cause_e unused_cause;
      for (int s = 0; s < 2; s++) begin
        if (bundle.slot[s].valid && op_qpp(bundle.slot[s].opcode)) begin
          qpp_commit(bundle.slot[s], expected[s]);
        end
      end
      for (int s = 0; s < 2; s++) begin
        syl_t    syl;
        wb_exp_t wb;
        bit [15:0] bytes;
        bit [127:0] data;
        syl = bundle.slot[s];
        if (!syl.valid || op_store(syl.opcode) || op_qpp(syl.opcode)) continue;
        unused_cause = check(syl, dtcm_of, ctrl_of, unused_value);
        bytes = touched(syl);
        if (bytes == 0) continue;
        wb.rd   = syl.rt;
        wb.vec  = op_vec(syl.opcode);
        wb.pair = op_pair(syl.opcode);
        if (ctrl_of) begin
          wb.data = 128'(ctrl_read(syl.base[15:0]));
        end else begin
          data = '0;
          for (int n = 0; n < 16; n++) data[8*n+:8] = mem[(syl.base+n)%DTCM_BYTES];
          case (syl.opcode)
            LS_LB:  wb.data = 128'(sext(32'(data[7:0]), 8));
            LS_LBU: wb.data = 128'(data[7:0]);
            LS_LH:  wb.data = 128'(sext(32'(data[15:0]), 16));
            LS_LHU: wb.data = 128'(data[15:0]);
            LS_LW:  wb.data = 128'(data[31:0]);
            LS_LD:  wb.data = 128'(data[63:0]);
            default: begin
              for (int lane = 0; lane < 8; lane++) begin
                wb.data[16*lane+:16] = syl.mask[lane] ? data[16*lane+:16] : syl.vdata[16*lane+:16];
              end
            end
          endcase
        end
        expected[s].push_back(wb);
      end

      for (int s = 0; s < 2; s++) begin
        syl_t syl;
        bit [15:0] bytes;
        bit [127:0] data;
        syl = bundle.slot[s];
        if (!syl.valid || !op_store(syl.opcode)) continue;
        unused_cause = check(syl, dtcm_of, ctrl_of, unused_value);
        if (ctrl_of) begin
          ctrl_write(syl.base[15:0], syl.sdata[31:0]);
          continue;
        end
        if (!dtcm_of) continue;
        bytes = touched(syl);
        data  = op_vec(syl.opcode) ? syl.vdata : 128'(syl.sdata);
        for (int n = 0; n < 16; n++) begin
          if (bytes[n]) mem[syl.base+n] = data[8*n+:8];
        end
      end
    endfunction

    function automatic void trap_entry(bit [31:0] pc, cause_e trap_cause, bit [31:0] value);
      epc     = pc;
      cause   = 32'(trap_cause);
      tval    = value;
      ppriv   = priv;
      pie     = ie;
      pdomain = domain;
      ie      = 1'b0;
      priv    = 1'b1;
    endfunction

    function automatic void trap_return();
      priv   = ppriv;
      ie     = pie;
      domain = pdomain;
    endfunction
  endclass

endpackage

// ============================================================================
// cas_dec_ls.sv : load-store syllable decode
// ============================================================================
module cas_dec_ls
  import cas_pkg::*;
  import cas_decode_pkg::*;
(
    input  logic                  present,
    input  logic      [SYL_W-1:0] syl,
    // Every lane of the bundle's tail mask is enabled
    input  logic                  full_tail,
    output slot_dec_t             dec
);

  logic   [5:0] opcode;
  logic   [4:0] f_rt;
  logic   [4:0] f_rb;
  amode_e       f_amode;
  logic   [4:0] f_ri;
  logic         f_cimm;
  logic   [2:0] f_pred;
  logic   [4:0] f_rs2;

  assign opcode  = syl[27:22];
  assign f_rt    = syl[21:17];
  assign f_rb    = syl[16:12];
  assign f_amode = amode_e'(syl[11:10]);
  assign f_ri    = syl[9:5];
  assign f_cimm  = syl[4];
  assign f_pred  = syl[2:0];
  assign f_rs2   = syl[11:7];

  // --------------------------------------------------------------------------
  // Operation kind
  // --------------------------------------------------------------------------
  logic known;
  logic is_load;
  logic is_pair;
  logic is_vec;
  logic uses_desc;
  logic uses_ri;
  logic mode_ok;

  always_comb begin
    case (opcode)
      LS_LB, LS_LBU, LS_LH, LS_LHU, LS_LW, LS_LD, LS_VLD, LS_SB, LS_SH, LS_SW, LS_SD, LS_VST:
      known = 1'b1;
      default: known = 1'b0;
    endcase
  end

  assign is_load = !opcode[3];
  assign is_pair = (opcode == LS_LD) || (opcode == LS_SD);
  assign is_vec = (opcode == LS_VLD) || (opcode == LS_VST);
  assign uses_desc = (f_amode == AM_CIRC);
  assign uses_ri = (f_amode == AM_REG) || (f_amode == AM_BREV) || ((f_amode == AM_CIRC) && !f_cimm);

  always_comb begin
    case (f_amode)
      AM_IMM:  mode_ok = 1'b1;
      AM_CIRC: mode_ok = !syl[3] && !f_rb[0];
      default: mode_ok = (syl[4:3] == '0);
    endcase
  end

  // --------------------------------------------------------------------------
  // QPP syllables, format Q
  // --------------------------------------------------------------------------
  logic is_qpp;
  logic qpp_access;
  logic qpp_gather;
  logic qpp_set_base;
  logic qpp_set_lanes;
  logic qpp_get_base;
  logic qpp_get_lanes;
  logic qpp_ok;

  always_comb begin
    is_qpp        = 1'b1;
    qpp_access    = 1'b0;
    qpp_gather    = 1'b0;
    qpp_set_base  = 1'b0;
    qpp_set_lanes = 1'b0;
    qpp_get_base  = 1'b0;
    qpp_get_lanes = 1'b0;
    case (opcode)
      LS_VLDQ: begin
        qpp_access = 1'b1;
        qpp_gather = 1'b1;
      end
      LS_VSTQ:            qpp_access = 1'b1;
      LS_QSETB:           qpp_set_base = 1'b1;
      LS_QSETP, LS_QSETH: qpp_set_lanes = 1'b1;
      LS_QGETB:           qpp_get_base = 1'b1;
      LS_QGETP, LS_QGETH: qpp_get_lanes = 1'b1;
      default:            is_qpp = 1'b0;
    endcase
  end

  // Must-be-zero fields, and an even pair for QGETB
  always_comb begin
    case (opcode)
      LS_VLDQ, LS_VSTQ: qpp_ok = (f_rb == '0) && (f_rs2 == '0);
      LS_QSETB:         qpp_ok = (f_rt == '0) && (f_pred == '0);
      LS_QGETB:         qpp_ok = (f_rb == '0) && (f_rs2 == '0) && (f_pred == '0) && !f_rt[0];
      default:          qpp_ok = (f_rb == '0) && (f_rs2 == '0) && (f_pred == '0);
    endcase
    qpp_ok = qpp_ok && (syl[5:3] == '0);
  end

  // --------------------------------------------------------------------------
  // Scalar read ports: base, then descriptor, index and store data in order
  // --------------------------------------------------------------------------
  logic [3:0]      want_en;
  logic [3:0][4:0] want_addr;
  logic [2:0]      reads;

  always_comb begin
    want_en[0]   = uses_desc;
    want_addr[0] = f_rb | 5'd1;
    want_en[1]   = uses_ri;
    want_addr[1] = f_ri;
    want_en[2]   = !is_load && !is_vec;
    want_addr[2] = f_rt;
    want_en[3]   = !is_load && is_pair;
    want_addr[3] = f_rt | 5'd1;
    reads        = 3'd1 + 3'(want_en[0]) + 3'(want_en[1]) + 3'(want_en[2]) + 3'(want_en[3]);
  end

  always_comb begin
    dec = '0;
    dec.present = present;
    dec.op = syl[OPND_W-1:0];
    dec.legal      = known && mode_ok && (reads <= 3'(SR_PORTS)) && !(is_pair && f_rt[0]) &&
        (is_vec || f_pred == '0) &&
        !(is_load && !is_vec && (f_rt == f_rb || (is_pair && (f_rt | 5'd1) == f_rb)));

    dec.sr_en[0] = 1'b1;
    dec.sr_addr[0] = f_rb;
    for (int w = 0; w < 4; w++) begin
      if (want_en[w] && !dec.sr_en[1]) begin
        dec.sr_en[1]   = 1'b1;
        dec.sr_addr[1] = want_addr[w];
      end else if (want_en[w] && !dec.sr_en[2]) begin
        dec.sr_en[2]   = 1'b1;
        dec.sr_addr[2] = want_addr[w];
      end
    end

    // Every access post-increments its base
    dec.sw_en      = 1'b1;
    dec.sw_addr    = f_rb;

    dec.ld_en      = is_load;
    dec.ld_vec     = is_vec;
    dec.ld_pair    = is_pair;
    dec.ld_addr    = f_rt;

    // A vector load reads vt only to keep the lanes its predicate or tail mask
    // leaves off. Under p0 and a full tail mask it keeps none, so it reads
    // nothing and issues behind an older load of vt without waiting. A tail
    // mask that commit finds wrong refetches the bundle, which then reads vt.
    dec.vr_en[0]   = is_vec && !(is_load && f_pred == '0 && full_tail);
    dec.vr_addr[0] = f_rt;
    dec.pr_en[0]   = is_vec;
    dec.pr_addr[0] = f_pred;

    // QPP syllables have no base register. VLDQ reads vt to keep its disabled lanes, as VLD
    // does, and the readbacks return through the load write-back.
    if (is_qpp) begin
      dec.legal      = qpp_ok;
      dec.sr_en      = '0;
      dec.sr_en[0]   = qpp_set_base;
      dec.sr_en[1]   = qpp_set_base;
      dec.sr_addr[1] = f_rs2;
      dec.sw_en      = 1'b0;
      dec.ld_en      = qpp_gather || qpp_get_base || qpp_get_lanes;
      dec.ld_vec     = qpp_gather || qpp_get_lanes;
      dec.ld_pair    = qpp_get_base;
      dec.vr_en[0]   = (qpp_access && !(qpp_gather && f_pred == '0 && full_tail)) ||
          qpp_set_lanes;
      dec.pr_en[0]   = qpp_access;
    end

    if (!present) dec = '0;
  end

  logic unused_fields;
  assign unused_fields = ^syl[31:28];

endmodule

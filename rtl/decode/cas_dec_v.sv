// ============================================================================
// cas_dec_v.sv : vector syllable decode for V0 or V1
// ============================================================================
module cas_dec_v
  import cas_pkg::*;
  import cas_decode_pkg::*;
#(
    parameter bit IS_V1   = 1'b0,
    parameter bit BUILD_M = 1'b1
) (
    input  logic                  present,
    input  logic      [SYL_W-1:0] syl,
    output slot_dec_t             dec
);

  logic [5:0] opcode;
  logic [4:0] f_vd;
  logic [4:0] f_va;
  logic [4:0] f_vb;
  logic [3:0] f_f4;
  logic [2:0] f_pred;

  assign opcode = syl[27:22];
  assign f_vd   = syl[21:17];
  assign f_va   = syl[16:12];
  assign f_vb   = syl[11:7];
  assign f_f4   = syl[6:3];
  assign f_pred = syl[2:0];

  // --------------------------------------------------------------------------
  // Operand usage
  // --------------------------------------------------------------------------
  logic known;
  logic read_a;
  logic read_b;
  logic read_d;
  logic merge_d;
  logic acc_pair;
  logic keep_pair;
  logic write_v;
  logic write_pair;
  logic write_r;
  logic write_p;
  logic read_rs;
  logic read_pred;
  logic mbz_ok;
  logic sat;
  logic [4:0] rs_addr;
  logic [4:0] vb_addr;
  logic [4:0] rd_addr;
  logic [4:0] d_addr;
  logic [4:0] d1_addr;

  always_comb begin
    known      = 1'b1;
    read_a     = 1'b1;
    read_b     = 1'b0;
    read_d     = 1'b1;
    merge_d    = 1'b0;
    acc_pair   = 1'b0;
    keep_pair  = 1'b0;
    write_v    = 1'b1;
    write_pair = 1'b0;
    write_r    = 1'b0;
    write_p    = 1'b0;
    read_rs    = 1'b0;
    read_pred  = 1'b1;
    mbz_ok     = 1'b1;
    sat        = 1'b0;
    rs_addr    = f_va;
    vb_addr    = f_vb;
    rd_addr    = f_vd;
    d_addr     = f_vd;
    d1_addr    = f_vd | 5'd1;

    case (opcode)
      // Vector ALU, both slots
      V_ADD, V_SUB, V_MIN, V_MAX, V_AND, V_OR, V_XOR: begin
        read_b  = 1'b1;
        merge_d = 1'b1;
      end
      V_ADDS, V_SUBS: begin
        read_b  = 1'b1;
        sat     = 1'b1;
        merge_d = 1'b1;
      end
      V_ABS, V_NEG, V_SHLS: begin
        mbz_ok  = (f_vb == '0);
        sat     = 1'b1;
        merge_d = 1'b1;
      end
      V_SHL, V_SRA, V_SRL, V_MOV: begin
        mbz_ok  = (f_vb == '0);
        merge_d = 1'b1;
      end
      V_SEL: begin
        read_b = 1'b1;
        mbz_ok = (f_f4 == '0);
      end
      V_CMPEQ, V_CMPLT, V_CMPLE: begin
        read_b  = 1'b1;
        read_d  = 1'b0;
        write_v = 1'b0;
        write_p = 1'b1;
        mbz_ok  = (f_vd[4:3] == '0);
      end
      V_BCAST: begin
        read_a  = 1'b0;
        read_rs = 1'b1;
        mbz_ok  = (f_vb == '0);
      end
      V_MOVI: read_a = 1'b0;
      V_RADD, V_RMAX, V_RMAXI: begin
        read_d  = 1'b0;
        write_v = 1'b0;
        write_r = 1'b1;
        mbz_ok  = (f_vb == '0);
      end
      default: begin
        if (!IS_V1) begin
          case (opcode)
            V0_MUL, V0_MAC, V0_MSU, V0_CMUL, V0_CMAC, V0_CMULJ, V0_CMACJ: begin
              read_b     = 1'b1;
              acc_pair   = 1'b1;
              write_pair = 1'b1;
              mbz_ok     = !f_vd[0];
              sat        = (opcode != V0_MUL);
            end
            // VRND reads the accumulator pair named by va
            V0_RND: begin
              read_b  = 1'b1;
              vb_addr = f_va | 5'd1;
              mbz_ok  = !f_va[0] && (f_vb == '0);
              sat     = 1'b1;
            end
            V0_MULR, V0_CMULR: begin
              read_b = 1'b1;
              sat    = 1'b1;
            end
            // VEXTR has the fields of its V1 form and writes the scalar port that VVACS uses
            V0_EXTR: begin
              read_d  = 1'b0;
              write_v = 1'b0;
              write_r = 1'b1;
              mbz_ok  = !f_f4[3];
            end
            // VEXT names a lane in the pred field, and its scalar is r16 to r31
            V0_EXT: begin
              known     = BUILD_M;
              read_b    = 1'b1;
              read_rs   = 1'b1;
              rs_addr   = {1'b1, f_f4};
              read_pred = 1'b0;
              sat       = 1'b1;
            end
            // VVACS reads va and va + 4 and writes a pair and r16 to r31. Its pred field is the
            // trellis group, so it reads no predicate.
            V0_VACS: begin
              read_b     = 1'b1;
              vb_addr    = f_va + 5'(VACS_UPPER_OFFSET);
              read_d     = 1'b0;
              write_pair = 1'b1;
              write_r    = 1'b1;
              rd_addr    = {1'b1, f_f4};
              read_rs    = 1'b1;
              rs_addr    = f_vb;
              read_pred  = 1'b0;
              mbz_ok     = !f_vd[0] && (f_va < 5'(VACS_VA_LIMIT)) && !f_pred[VACS_PRED_MBZ];
            end
            // VFFT4 takes x1 and x3 on the read ports of the accumulator pair. The pipe keeps
            // the disabled lanes of vd and vd + 1 from reads of its own.
            V0_FFT4: begin
              read_b     = 1'b1;
              acc_pair   = 1'b1;
              d_addr     = f_va | 5'd1;
              d1_addr    = f_vb | 5'd1;
              keep_pair  = 1'b1;
              write_pair = 1'b1;
              sat        = 1'b1;
              mbz_ok     = !f_vd[0] && !f_va[0] && !f_vb[0];
            end
            default: known = 1'b0;
          endcase
        end else begin
          case (opcode)
            V1_ILV, V1_DILV, V1_CILV, V1_CDILV: begin
              read_b = 1'b1;
              mbz_ok = (f_f4[3:1] == '0);
            end
            V1_ROT, V1_SPLAT: mbz_ok = !f_f4[3];
            V1_EXTR: begin
              read_d  = 1'b0;
              write_v = 1'b0;
              write_r = 1'b1;
              mbz_ok  = !f_f4[3];
            end
            V1_INS: begin
              read_a  = 1'b0;
              read_rs = 1'b1;
              mbz_ok  = !f_f4[3];
            end
            V1_PERM:          read_b = 1'b1;
            V1_REV:           ;
            V1_PACK8, V1_PACK6, V1_PACK4: begin
              read_b = 1'b1;
              read_d = 1'b0;
              sat    = 1'b1;
            end
            V1_UNPK8, V1_UNPK6, V1_UNPK4: begin
              mbz_ok = (f_vb[4:1] == '0);
              sat    = 1'b1;
            end
            V1_ACSF, V1_ACSB: begin
              known   = BUILD_M;
              read_rs = 1'b1;
              rs_addr = f_vb;
              sat     = 1'b1;
            end
            default:          known = 1'b0;
          endcase
        end
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Decoded syllable
  // --------------------------------------------------------------------------
  always_comb begin
    dec            = '0;
    dec.present    = present;
    dec.op         = syl[OPND_W-1:0];
    dec.legal      = known && mbz_ok;

    dec.vr_en[0]   = read_a;
    dec.vr_addr[0] = f_va;
    dec.vr_en[1]   = read_b;
    dec.vr_addr[1] = vb_addr;
    dec.vr_en[2]   = read_d;
    dec.vd_merge   = merge_d;
    dec.vr_addr[2] = d_addr;
    dec.vr_en[3]   = acc_pair;
    dec.vr_addr[3] = d1_addr;
    dec.keep_pair  = keep_pair;

    dec.sr_en[0]   = read_rs;
    dec.sr_addr[0] = rs_addr;
    dec.pr_en[0]   = read_pred;
    dec.pr_addr[0] = f_pred;

    dec.vw_en      = write_v;
    dec.vw_pair    = write_pair;
    dec.vw_addr    = f_vd;
    dec.sw_en      = write_r;
    dec.sw_slow    = 1'b1;
    dec.sw_addr    = rd_addr;
    dec.pw_en      = write_p;
    dec.pw_slow    = 1'b1;
    dec.pw_addr    = f_vd[2:0];
    dec.sticky_w   = sat;

    if (!present) dec = '0;
  end

  logic unused_fields;
  assign unused_fields = ^syl[31:28];

endmodule

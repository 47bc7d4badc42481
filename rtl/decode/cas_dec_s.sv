// ============================================================================
// cas_dec_s.sv : scalar syllable decode
// ============================================================================
module cas_dec_s
  import cas_pkg::*;
  import cas_decode_pkg::*;
(
    input  logic                  present,
    input  logic      [SYL_W-1:0] syl,
    input  logic      [      2:0] nsyl,
    input  logic                  priv,
    output slot_dec_t             dec,
    output logic                  privileged
);

  logic [5:0] opcode;
  logic [4:0] f_rd;
  logic [4:0] f_rs1;
  logic [4:0] f_rs2;
  logic [2:0] f_pd;
  logic [2:0] f_pa;
  logic [2:0] f_pb;
  logic [9:0] f_end10;

  assign opcode  = syl[27:22];
  assign f_rd    = syl[21:17];
  assign f_rs1   = syl[16:12];
  assign f_rs2   = syl[11:7];
  assign f_pd    = syl[19:17];
  assign f_pa    = syl[14:12];
  assign f_pb    = syl[9:7];
  assign f_end10 = syl[9:0];

  always_comb begin
    dec         = '0;
    dec.present = present;
    dec.op      = syl[OPND_W-1:0];
    privileged  = 1'b0;

    case (opcode)
      // Register ALU and multiply
      S_NOP: dec.legal = (syl[21:0] == '0);

      S_ADD, S_SUB, S_AND, S_OR, S_XOR, S_SLL, S_SRL, S_SRA, S_SLT, S_SLTU, S_MIN, S_MAX,
      S_ADDS, S_SUBS, S_ADDH2S, S_ADDPK, S_MUL, S_MULH, S_MULHU, S_ADDM: begin
        dec.legal = (syl[6:0] == '0);
        dec.sr_en[1:0] = 2'b11;
        dec.sr_addr[0] = f_rs1;
        dec.sr_addr[1] = f_rs2;
        dec.sw_en = 1'b1;
        dec.sw_addr = f_rd;
        dec.sw_slow = (opcode == S_MUL) || (opcode == S_MULH) || (opcode == S_MULHU);
        dec.sticky_w   = (opcode == S_ADDS) || (opcode == S_SUBS) || (opcode == S_ADDH2S) ||
            (opcode == S_ADDPK);
      end

      // Immediate ALU
      S_ADDI, S_ANDI, S_ORI, S_XORI, S_SLTI, S_SLLI, S_SRLI, S_SRAI: begin
        dec.legal      = !((opcode == S_SLLI || opcode == S_SRLI || opcode == S_SRAI) &&
                           syl[11:5] != '0);
        dec.sr_en[0] = 1'b1;
        dec.sr_addr[0] = f_rs1;
        dec.sw_en = 1'b1;
        dec.sw_addr = f_rd;
      end

      S_MOVI: begin
        dec.legal   = 1'b1;
        dec.sw_en   = 1'b1;
        dec.sw_addr = f_rd;
      end

      // MOVHI keeps the low half, so it reads its own destination
      S_MOVHI: begin
        dec.legal      = !syl[16];
        dec.sr_en[0]   = 1'b1;
        dec.sr_addr[0] = f_rd;
        dec.sw_en      = 1'b1;
        dec.sw_addr    = f_rd;
      end

      // Control transfer
      S_J: dec.legal = 1'b1;

      S_CALL: begin
        dec.legal   = 1'b1;
        dec.sw_en   = 1'b1;
        dec.sw_addr = 5'd31;
      end

      S_JR, S_CALLR: begin
        dec.legal      = (f_rd == '0) && (syl[11:0] == '0);
        dec.sr_en[0]   = 1'b1;
        dec.sr_addr[0] = f_rs1;
        dec.sw_en      = (opcode == S_CALLR);
        dec.sw_addr    = 5'd31;
      end

      S_BEQ, S_BNE, S_BLT, S_BGE, S_BLTU, S_BGEU,
      S_BEQ | 6'h10, S_BNE | 6'h10, S_BLT | 6'h10, S_BGE | 6'h10, S_BLTU | 6'h10,
      S_BGEU | 6'h10: begin
        dec.legal      = 1'b1;
        dec.sr_en[1:0] = 2'b11;
        dec.sr_addr[0] = syl[21:17];
        dec.sr_addr[1] = syl[16:12];
      end

      S_RETT, S_WFI: begin
        dec.legal  = (syl[21:0] == '0);
        privileged = !priv;
      end

      S_TRAP: dec.legal = (syl[21:12] == '0);

      // Loop setup, END must lie past START
      S_LOOPI: dec.legal = ({7'd0, nsyl} < f_end10);

      S_LOOPR: begin
        dec.legal      = ({7'd0, nsyl} < f_end10) && (syl[19:17] == '0) && (syl[11:10] == '0);
        dec.sr_en[0]   = 1'b1;
        dec.sr_addr[0] = f_rs1;
      end

      // CSR moves
      S_CSRR: begin
        dec.legal    = (f_rs1 == '0) && (syl[11:0] == CSR_STICKY || syl[11:0] == CSR_CYCLE);
        dec.sw_en    = 1'b1;
        dec.sw_addr  = f_rd;
        dec.sticky_r = (syl[11:0] == CSR_STICKY);
      end

      S_CSRW: begin
        dec.legal      = (f_rd == '0) && (syl[11:0] == CSR_STICKY);
        dec.sr_en[0]   = 1'b1;
        dec.sr_addr[0] = f_rs1;
        dec.sticky_w   = 1'b1;
      end

      // Predicate logic
      S_PAND, S_POR, S_PXOR, S_PANDN: begin
        dec.legal      = (syl[21:20] == '0) && (syl[16:15] == '0) && (syl[11:10] == '0) &&
            (syl[6:0] == '0);
        dec.pr_en = 2'b11;
        dec.pr_addr[0] = f_pa;
        dec.pr_addr[1] = f_pb;
        dec.pw_en = 1'b1;
        dec.pw_addr = f_pd;
      end

      S_PMOV: begin
        dec.legal      = (syl[21:20] == '0) && (syl[11:0] == '0);
        dec.sr_en[0]   = 1'b1;
        dec.sr_addr[0] = f_rs1;
        dec.pw_en      = 1'b1;
        dec.pw_addr    = f_pd;
      end

      S_PGET: begin
        dec.legal      = (syl[16:15] == '0) && (syl[11:0] == '0);
        dec.pr_en[0]   = 1'b1;
        dec.pr_addr[0] = f_pa;
        dec.sw_en      = 1'b1;
        dec.sw_addr    = f_rd;
      end

      default: dec.legal = 1'b0;
    endcase

    if (!present) begin
      dec        = '0;
      privileged = 1'b0;
    end
  end

  logic unused_fields;
  assign unused_fields = ^syl[31:28];

endmodule

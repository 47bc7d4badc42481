// ============================================================================
// cas_scalar.sv : scalar slot ALU, multiply, branches and predicates
// ============================================================================
module cas_scalar
  import cas_pkg::*;
(
    input  logic      clk,
    input  logic      en,
    input  s_issue_t  issue,
    output s_result_t result
);

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------
  logic [ 5:0] opcode;
  logic [31:0] rs1;
  logic [31:0] rs2;
  logic [31:0] imm12;
  logic [31:0] imm17;
  logic [31:0] off12;
  logic [31:0] off22;
  logic [31:0] end_offset;
  logic [31:0] count10;
  logic [ 4:0] shamt;

  assign opcode     = issue.op[27:22];
  assign rs1        = issue.rs1;
  assign rs2        = issue.rs2;
  assign imm12      = {{20{issue.op[11]}}, issue.op[11:0]};
  assign imm17      = {{15{issue.op[16]}}, issue.op[16:0]};
  assign off12      = {{18{issue.op[11]}}, issue.op[11:0], 2'b00};
  assign off22      = {{8{issue.op[21]}}, issue.op[21:0], 2'b00};
  assign end_offset = {20'd0, issue.op[9:0], 2'b00};
  assign count10    = {22'd0, issue.op[19:10]};
  assign shamt      = opcode[4] ? issue.op[4:0] : rs2[4:0];

  // --------------------------------------------------------------------------
  // Saturating adds
  // --------------------------------------------------------------------------
  logic [32:0] sum33;
  logic [32:0] diff33;
  logic [31:0] adds;
  logic [31:0] subs;
  logic        adds_sat;
  logic        subs_sat;
  logic [16:0] low17;
  logic [16:0] high17;
  logic [15:0] low_sat;
  logic [15:0] high_sat;
  logic        low_clamp;
  logic        high_clamp;

  assign sum33      = {rs1[31], rs1} + {rs2[31], rs2};
  assign diff33     = {rs1[31], rs1} - {rs2[31], rs2};
  assign adds_sat   = sum33[32] != sum33[31];
  assign subs_sat   = diff33[32] != diff33[31];
  assign adds       = adds_sat ? {sum33[32], {31{!sum33[32]}}} : sum33[31:0];
  assign subs       = subs_sat ? {diff33[32], {31{!diff33[32]}}} : diff33[31:0];

  assign low17      = {rs1[15], rs1[15:0]} + {rs2[15], rs2[15:0]};
  assign high17     = {rs1[31], rs1[31:16]} + {rs2[31], rs2[31:16]};
  assign low_clamp  = low17[16] != low17[15];
  assign high_clamp = high17[16] != high17[15];
  assign low_sat    = low_clamp ? {low17[16], {15{!low17[16]}}} : low17[15:0];
  assign high_sat   = high_clamp ? {high17[16], {15{!high17[16]}}} : high17[15:0];

  // --------------------------------------------------------------------------
  // Modular add for the interleaver step
  // --------------------------------------------------------------------------
  logic [31:0] addm_sum;
  logic [31:0] addm_wrap;

  assign addm_sum  = rs1 + {16'd0, rs2[15:0]};
  assign addm_wrap = addm_sum - {16'd0, rs2[31:16]};

  // --------------------------------------------------------------------------
  // ALU and moves
  // --------------------------------------------------------------------------
  logic [     31:0] alu;
  logic             sat;
  logic [LANES-1:0] pdata;

  always_comb begin
    alu = '0;
    sat = 1'b0;
    case (opcode)
      S_ADD:           alu = rs1 + rs2;
      S_SUB:           alu = rs1 - rs2;
      S_AND:           alu = rs1 & rs2;
      S_OR:            alu = rs1 | rs2;
      S_XOR:           alu = rs1 ^ rs2;
      S_SLL, S_SLLI:   alu = rs1 << shamt;
      S_SRL, S_SRLI:   alu = rs1 >> shamt;
      S_SRA, S_SRAI:   alu = 32'($signed(rs1) >>> shamt);
      S_SLT:           alu = {31'd0, $signed(rs1) < $signed(rs2)};
      S_SLTU:          alu = {31'd0, rs1 < rs2};
      S_MIN:           alu = ($signed(rs1) < $signed(rs2)) ? rs1 : rs2;
      S_MAX:           alu = ($signed(rs1) < $signed(rs2)) ? rs2 : rs1;
      S_ADDS: begin
        alu = adds;
        sat = adds_sat;
      end
      S_SUBS: begin
        alu = subs;
        sat = subs_sat;
      end
      S_ADDH2S: begin
        alu = {high_sat, low_sat};
        sat = low_clamp || high_clamp;
      end
      S_ADDPK: begin
        alu = {rs1[31:16], low_sat};
        sat = low_clamp;
      end
      S_ADDM:          alu = (addm_sum >= {16'd0, rs2[31:16]}) ? addm_wrap : addm_sum;
      S_ADDI:          alu = rs1 + imm12;
      S_ANDI:          alu = rs1 & imm12;
      S_ORI:           alu = rs1 | imm12;
      S_XORI:          alu = rs1 ^ imm12;
      S_SLTI:          alu = {31'd0, $signed(rs1) < $signed(imm12)};
      S_MOVI:          alu = imm17;
      S_MOVHI:         alu = {issue.op[15:0], rs1[15:0]};
      S_CALL, S_CALLR: alu = issue.fallthrough;
      S_CSRR:          alu = issue.csr;
      S_CSRW, S_LOOPR: alu = rs1;
      S_LOOPI:         alu = count10;
      S_PGET:          alu = {24'd0, issue.pa};
      default:         alu = '0;
    endcase
  end

  always_comb begin
    case (opcode)
      S_PAND:  pdata = issue.pa & issue.pb;
      S_POR:   pdata = issue.pa | issue.pb;
      S_PXOR:  pdata = issue.pa ^ issue.pb;
      S_PANDN: pdata = issue.pa & ~issue.pb;
      S_PMOV:  pdata = rs1[LANES-1:0];
      default: pdata = '0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Branches, jumps and loop setup
  // --------------------------------------------------------------------------
  logic        cond;
  logic        taken;
  logic [31:0] target;

  always_comb begin
    case (opcode[2:0])
      3'd0:    cond = (rs1 == rs2);
      3'd1:    cond = (rs1 != rs2);
      3'd2:    cond = $signed(rs1) < $signed(rs2);
      3'd3:    cond = $signed(rs1) >= $signed(rs2);
      3'd4:    cond = rs1 < rs2;
      default: cond = rs1 >= rs2;
    endcase
  end

  // A loop setup is taken when its count is zero, and it then skips to END
  always_comb begin
    taken  = 1'b0;
    target = issue.pc + off12;
    case (opcode)
      S_J, S_CALL: begin
        taken  = 1'b1;
        target = issue.pc + off22;
      end
      S_JR, S_CALLR: begin
        taken  = 1'b1;
        target = {rs1[31:2], 2'b00};
      end
      S_BEQ, S_BNE, S_BLT, S_BGE, S_BLTU, S_BGEU,
      S_BEQ | 6'h10, S_BNE | 6'h10, S_BLT | 6'h10, S_BGE | 6'h10, S_BLTU | 6'h10,
      S_BGEU | 6'h10:
      taken = cond;
      S_LOOPI: begin
        taken  = (count10 == '0);
        target = issue.pc + end_offset;
      end
      S_LOOPR: begin
        taken  = (rs1 == '0);
        target = issue.pc + end_offset;
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Multiply, partial products in EX1 and their sum in EX2
  // --------------------------------------------------------------------------
  logic               mul_signed;
  logic signed [16:0] a_high;
  logic signed [16:0] b_high;
  logic signed [16:0] a_low;
  logic signed [16:0] b_low;

  assign mul_signed = (opcode == S_MULH);
  assign a_high     = {mul_signed && rs1[31], rs1[31:16]};
  assign b_high     = {mul_signed && rs2[31], rs2[31:16]};
  assign a_low      = {1'b0, rs1[15:0]};
  assign b_low      = {1'b0, rs2[15:0]};

  logic signed [     33:0] pp_ll_q;
  logic signed [     33:0] pp_lh_q;
  logic signed [     33:0] pp_hl_q;
  logic signed [     33:0] pp_hh_q;
  logic                    is_mul_q;
  logic                    mul_high_q;
  logic        [     31:0] alu_q;
  logic        [LANES-1:0] pdata_q;
  logic                    taken_q;
  logic        [     31:0] target_q;
  logic                    sat_q;

  always_ff @(posedge clk) begin
    if (en) begin
      pp_ll_q    <= a_low * b_low;
      pp_lh_q    <= a_low * b_high;
      pp_hl_q    <= a_high * b_low;
      pp_hh_q    <= a_high * b_high;
      is_mul_q   <= issue.valid && (opcode == S_MUL || opcode == S_MULH || opcode == S_MULHU);
      mul_high_q <= (opcode != S_MUL);
      alu_q      <= alu;
      pdata_q    <= pdata;
      taken_q    <= issue.valid && taken;
      target_q   <= target;
      sat_q      <= issue.valid && sat;
    end
  end

  logic signed [63:0] product;

  assign product = 64'(pp_ll_q) + (64'(pp_lh_q) <<< 16) + (64'(pp_hl_q) <<< 16) +
      (64'(pp_hh_q) <<< 32);

  // --------------------------------------------------------------------------
  // EX2 view
  // --------------------------------------------------------------------------
  always_comb begin
    result        = '0;
    result.data   = is_mul_q ? (mul_high_q ? product[63:32] : product[31:0]) : alu_q;
    result.pdata  = pdata_q;
    result.taken  = taken_q;
    result.target = target_q;
    result.sat    = sat_q;
  end

endmodule

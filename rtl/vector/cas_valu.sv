// ============================================================================
// cas_valu.sv : vector ALU shared by both vector slots
// ============================================================================
module cas_valu
  import cas_pkg::*;
  import cas_vector_pkg::*;
(
    input  logic      clk,
    input  logic      en,
    input  logic      sel,
    // The accumulator pair is not an ALU operand
    /* verilator lint_off UNUSEDSIGNAL */
    input  v_issue_t  issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output v_result_t result
);

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  localparam int SUM_W = XLEN;
  localparam int SHIFT_W = LANE_W + (1 << F4_W);

  typedef logic signed [LANE_W-1:0] lane_t;

  logic  [     OPC_W-1:0] opc;
  logic  [      F4_W-1:0] shift;
  logic  [LANE_IDX_W-1:0] index;
  lane_t                  a      [LANES];
  lane_t                  b      [LANES];
  lane_t                  old    [LANES];
  lane_t                  scalar;
  lane_t                  imm;

  always_comb begin
    opc    = opcode(issue.op);
    shift  = shift_field(issue.op);
    index  = shift[LANE_IDX_W-1:0];
    scalar = issue.rs[LANE_W-1:0];
    imm    = LANE_W'(signed'(issue.op[IMM10_LSB+:IMM10_W]));
    for (int lane = 0; lane < LANES; lane++) begin
      a[lane]   = issue.va[lane*LANE_W+:LANE_W];
      b[lane]   = issue.vb[lane*LANE_W+:LANE_W];
      old[lane] = issue.vd[lane*LANE_W+:LANE_W];
    end
  end

  // --------------------------------------------------------------------------
  // Lane operations
  // --------------------------------------------------------------------------
  lane_t                     value   [LANES];
  logic        [  LANES-1:0] clip;
  logic        [  LANES-1:0] compare;
  logic        [  LANES-1:0] write;
  logic signed [   LANE_W:0] wide;
  logic signed [SHIFT_W-1:0] shifted;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      value[lane]   = old[lane];
      clip[lane]    = 1'b0;
      compare[lane] = 1'b0;
      wide          = '0;
      shifted       = '0;
      unique case (opc)
        V_ADD:   value[lane] = a[lane] + b[lane];
        V_SUB:   value[lane] = a[lane] - b[lane];
        V_ADDS, V_SUBS, V_ABS, V_NEG: begin
          unique case (opc)
            V_ADDS:  wide = (LANE_W + 1)'(a[lane]) + (LANE_W + 1)'(b[lane]);
            V_SUBS:  wide = (LANE_W + 1)'(a[lane]) - (LANE_W + 1)'(b[lane]);
            V_ABS:   wide = a[lane][LANE_W-1] ? -(LANE_W + 1)'(a[lane]) : (LANE_W + 1)'(a[lane]);
            default: wide = -(LANE_W + 1)'(a[lane]);
          endcase
          clip[lane]  = wide[LANE_W] != wide[LANE_W-1];
          value[lane] = clip[lane] ? (wide[LANE_W] ? LANE_MIN : LANE_MAX) : wide[LANE_W-1:0];
        end
        V_MIN:   value[lane] = (a[lane] < b[lane]) ? a[lane] : b[lane];
        V_MAX:   value[lane] = (a[lane] > b[lane]) ? a[lane] : b[lane];
        V_AND:   value[lane] = a[lane] & b[lane];
        V_OR:    value[lane] = a[lane] | b[lane];
        V_XOR:   value[lane] = a[lane] ^ b[lane];
        V_SHL:   value[lane] = a[lane] << shift;
        V_SRA:   value[lane] = a[lane] >>> shift;
        V_SRL:   value[lane] = lane_t'(unsigned'(a[lane]) >> shift);
        V_SHLS: begin
          shifted = SHIFT_W'(a[lane]) <<< shift;
          clip[lane] = shifted != SHIFT_W'(lane_t'(shifted[LANE_W-1:0]));
          value[lane] = clip[lane] ? (a[lane][LANE_W-1] ? LANE_MIN : LANE_MAX) :
              shifted[LANE_W-1:0];
        end
        V_SEL:   value[lane] = issue.mask[lane] ? a[lane] : b[lane];
        V_CMPEQ: compare[lane] = a[lane] == b[lane];
        V_CMPLT: compare[lane] = a[lane] < b[lane];
        V_CMPLE: compare[lane] = a[lane] <= b[lane];
        V_BCAST: value[lane] = scalar;
        V_MOVI:  value[lane] = imm;
        V_MOV:   value[lane] = a[lane];
        default: value[lane] = old[lane];
      endcase
    end
  end

  // VSEL is masked by the tail alone, because its predicate selects
  always_comb begin
    write = (opc == V_SEL) ? issue.tail : issue.mask;
  end

  // --------------------------------------------------------------------------
  // Reductions
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  found;
    lane_t                 value;
    logic [LANE_IDX_W-1:0] index;
  } peak_t;

  function automatic peak_t peak_merge(input peak_t low, input peak_t high);
    if (high.found && (!low.found || high.value > low.value)) return high;
    return low;
  endfunction

  logic signed [SUM_W-1:0] sum_l1 [LANES/2];
  logic signed [SUM_W-1:0] sum_l2 [LANES/4];
  logic signed [SUM_W-1:0] sum;
  peak_t                   peak_l0[  LANES];
  peak_t                   peak_l1[LANES/2];
  peak_t                   peak_l2[LANES/4];
  peak_t                   peak;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      peak_l0[lane] = '{found: issue.mask[lane], value: a[lane], index: LANE_IDX_W'(lane)};
    end
    for (int pair = 0; pair < LANES / 2; pair++) begin
      sum_l1[pair] = (issue.mask[2*pair] ? SUM_W'(a[2*pair]) : '0) +
          (issue.mask[2*pair+1] ? SUM_W'(a[2*pair+1]) : '0);
      peak_l1[pair] = peak_merge(peak_l0[2*pair], peak_l0[2*pair+1]);
    end
    for (int quad = 0; quad < LANES / 4; quad++) begin
      sum_l2[quad]  = sum_l1[2*quad] + sum_l1[2*quad+1];
      peak_l2[quad] = peak_merge(peak_l1[2*quad], peak_l1[2*quad+1]);
    end
    sum  = sum_l2[0] + sum_l2[1];
    peak = peak_merge(peak_l2[0], peak_l2[1]);
  end

  // --------------------------------------------------------------------------
  // Stage 1 result register
  // --------------------------------------------------------------------------
  v_result_t next;

  always_comb begin
    next = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      next.vd[lane*LANE_W+:LANE_W] = write[lane] ? value[lane] : old[lane];
    end
    next.pd = compare & issue.mask;
    unique case (opc)
      V_RADD:  next.rd = sum;
      V_RMAX:  next.rd = peak.found ? XLEN'(peak.value) : XLEN'(LANE_MIN);
      V_RMAXI: next.rd = peak.found ? XLEN'(peak.index) : '0;
      V0_EXTR: next.rd = XLEN'(a[index]);
      default: next.rd = '0;
    endcase
    next.sat[STK_VALU] = |(clip & write);
  end

  always_ff @(posedge clk) begin
    if (en && sel) result <= next;
  end

endmodule

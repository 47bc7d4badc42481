// ============================================================================
// cas_vperm.sv : V1 shuffles and lane moves
// ============================================================================
module cas_vperm
  import cas_pkg::*;
  import cas_vector_pkg::*;
(
    input  logic      clk,
    input  logic      en,
    input  logic      sel,
    // The tail and the accumulator pair are not permute operands
    /* verilator lint_off UNUSEDSIGNAL */
    input  v_issue_t  issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output v_result_t result
);

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  localparam int HALF_LANES = LANES / 2;

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [ELEM_W-1:0] elem_t;

  logic  [     OPC_W-1:0] opc;
  logic  [LANE_IDX_W-1:0] index;
  logic                   half;
  lane_t                  a     [LANES];
  lane_t                  b     [LANES];
  lane_t                  old   [LANES];
  elem_t                  a_elem[ELEMS];
  elem_t                  b_elem[ELEMS];

  always_comb begin
    opc   = opcode(issue.op);
    index = shift_field(issue.op) [LANE_IDX_W-1:0];
    half  = issue.op[F4_LSB];
    for (int lane = 0; lane < LANES; lane++) begin
      a[lane]   = issue.va[lane*LANE_W+:LANE_W];
      b[lane]   = issue.vb[lane*LANE_W+:LANE_W];
      old[lane] = issue.vd[lane*LANE_W+:LANE_W];
    end
    for (int elem = 0; elem < ELEMS; elem++) begin
      a_elem[elem] = issue.va[elem*ELEM_W+:ELEM_W];
      b_elem[elem] = issue.vb[elem*ELEM_W+:ELEM_W];
    end
  end

  // --------------------------------------------------------------------------
  // Shuffles
  // --------------------------------------------------------------------------
  lane_t                  value     [LANES];
  elem_t                  elem_value[ELEMS];
  logic  [LANE_IDX_W-1:0] source;

  always_comb begin
    for (int elem = 0; elem < ELEMS; elem++) begin
      elem_value[elem] = '0;
    end
    unique case (opc)
      V1_CILV: begin
        elem_value[0] = a_elem[2*half];
        elem_value[1] = b_elem[2*half];
        elem_value[2] = a_elem[2*half+1];
        elem_value[3] = b_elem[2*half+1];
      end
      V1_CDILV: begin
        elem_value[0] = a_elem[{1'b0, half}];
        elem_value[1] = a_elem[2+half];
        elem_value[2] = b_elem[{1'b0, half}];
        elem_value[3] = b_elem[2+half];
      end
      default: ;
    endcase

    for (int lane = 0; lane < LANES; lane++) begin
      source = LANE_IDX_W'(lane) + index;
      unique case (opc)
        V1_ILV:
        value[lane] = (lane % 2 == 0) ? a[lane/2+HALF_LANES*half] : b[lane/2+HALF_LANES*half];
        V1_DILV: value[lane] = (lane < HALF_LANES) ? a[2*lane+half] : b[2*(lane-HALF_LANES)+half];
        V1_CILV, V1_CDILV: value[lane] = elem_value[lane/2][(lane%2)*LANE_W+:LANE_W];
        V1_ROT: value[lane] = a[source];
        V1_SPLAT: value[lane] = a[index];
        V1_INS: value[lane] = (LANE_IDX_W'(lane) == index) ? issue.rs[LANE_W-1:0] : old[lane];
        V1_PERM: value[lane] = a[b[lane][LANE_IDX_W-1:0]];
        V1_REV: value[lane] = a[LANES-1-lane];
        default: value[lane] = old[lane];
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1 result register
  // --------------------------------------------------------------------------
  v_result_t next;

  always_comb begin
    next = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      next.vd[lane*LANE_W+:LANE_W] = issue.mask[lane] ? value[lane] : old[lane];
    end
    next.rd = XLEN'(signed'(a[index]));
  end

  always_ff @(posedge clk) begin
    if (en && sel) result <= next;
  end

endmodule

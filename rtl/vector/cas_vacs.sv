// ============================================================================
// cas_vacs.sv : Viterbi add-compare-select for the control code
// ============================================================================
module cas_vacs
  import cas_pkg::*;
  import cas_vector_pkg::*;
(
    input  logic      clk,
    input  logic      en,
    input  logic      sel,
    // Only the two old metric registers, the soft bits and the group are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  v_issue_t  issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output v_result_t result
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int SOFT_W = 8;
  localparam int BRANCH_W = 10;
  localparam int DECISIONS = 2 * LANES;

  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic signed [SOFT_W-1:0] soft_t;
  typedef logic signed [BRANCH_W-1:0] branch_t;

  // --------------------------------------------------------------------------
  // Stage 1: branch metrics and candidate sums
  // --------------------------------------------------------------------------
  // Old states j = 8r + i and j + 32 lead to new states 2j (u = 0) and 2j + 1.
  // Both generators' end taps are set, so bm(j, 1) = bm(j + 32, 0) = -bm(j, 0)
  // and bm(j + 32, 1) = bm(j, 0).
  logic    [VACS_GROUP_W-1:0] group;
  soft_t                      soft_bit    [VACS_CODE_BITS];
  logic    [VACS_STATE_W-1:0] old_state;
  logic                       code_bit;
  branch_t                    branch      [         LANES];
  lane_t                      lower_metric[         LANES];
  lane_t                      upper_metric[         LANES];
  lane_t                      lower       [     DECISIONS];
  lane_t                      upper       [     DECISIONS];

  always_comb begin
    group = issue.op[PRED_LSB+:VACS_GROUP_W];
    for (int n = 0; n < VACS_CODE_BITS; n++) begin
      soft_bit[n] = issue.rs[n*SOFT_W+:SOFT_W];
    end

    for (int i = 0; i < LANES; i++) begin
      old_state = {1'b0, group, LANE_IDX_W'(i)};
      branch[i] = '0;
      for (int n = 0; n < VACS_CODE_BITS; n++) begin
        code_bit = ^(old_state & VACS_TAP_MASK[n]);
        if (code_bit) branch[i] = branch[i] + BRANCH_W'(soft_bit[n]);
        else branch[i] = branch[i] - BRANCH_W'(soft_bit[n]);
      end
      lower_metric[i] = issue.va[i*LANE_W+:LANE_W];
      upper_metric[i] = issue.vb[i*LANE_W+:LANE_W];
    end

    for (int t = 0; t < DECISIONS; t++) begin
      if (t % 2 == 0) begin
        lower[t] = lower_metric[t/2] + LANE_W'(branch[t/2]);
        upper[t] = upper_metric[t/2] - LANE_W'(branch[t/2]);
      end else begin
        lower[t] = lower_metric[t/2] - LANE_W'(branch[t/2]);
        upper[t] = upper_metric[t/2] + LANE_W'(branch[t/2]);
      end
    end
  end

  lane_t lower_q[DECISIONS];
  lane_t upper_q[DECISIONS];

  always_ff @(posedge clk) begin
    if (en && sel) begin
      lower_q <= lower;
      upper_q <= upper;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: wrapping compare and select
  // --------------------------------------------------------------------------
  // The spread of the metrics stays below 2^15, so the sign of the 16-bit
  // difference is the sign of the true one. A tie keeps the lower old state.
  lane_t                 difference[DECISIONS];
  logic  [DECISIONS-1:0] decision;
  lane_t                 survivor  [DECISIONS];

  always_comb begin
    for (int t = 0; t < DECISIONS; t++) begin
      difference[t] = upper_q[t] - lower_q[t];
      decision[t]   = !difference[t][LANE_W-1] && (difference[t] != '0);
      survivor[t]   = decision[t] ? upper_q[t] : lower_q[t];
    end

    result = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      result.vd[lane*LANE_W+:LANE_W]  = survivor[lane];
      result.vd1[lane*LANE_W+:LANE_W] = survivor[LANES+lane];
    end
    result.rd = {{(XLEN - DECISIONS) {1'b0}}, decision};
  end

endmodule

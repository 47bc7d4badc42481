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
  // All three generators tap both ends, so bm(j, 1) = bm(j + 32, 0) = -bm(j, 0)
  // and bm(j + 32, 1) = bm(j, 0). The eight signed sums of the soft bits are
  // formed first, and each lane picks bm(j, 0) and its negation by the group, so
  // that only one carry chain precedes the candidate adds.
  localparam int SIGN_SETS = 2 ** VACS_CODE_BITS;
  localparam int GROUPS = 2 ** VACS_GROUP_W;

  logic    [VACS_GROUP_W-1:0] group;
  soft_t                      soft_bit    [VACS_CODE_BITS];
  branch_t                    sign_sum    [     SIGN_SETS];
  logic    [VACS_STATE_W-1:0] old_state;
  branch_t                    branch_pos  [         LANES];
  branch_t                    branch_neg  [         LANES];
  lane_t                      lower_metric[         LANES];
  lane_t                      upper_metric[         LANES];
  lane_t                      lower       [     DECISIONS];
  lane_t                      upper       [     DECISIONS];

  always_comb begin
    group = issue.op[PRED_LSB+:VACS_GROUP_W];
    for (int n = 0; n < VACS_CODE_BITS; n++) begin
      soft_bit[n] = issue.rs[n*SOFT_W+:SOFT_W];
    end

    // Sum of every sign pattern, bit n of the pattern set for +L_n
    for (int c = 0; c < SIGN_SETS; c++) begin
      sign_sum[c] = '0;
      for (int n = 0; n < VACS_CODE_BITS; n++) begin
        if (c[n]) sign_sum[c] = sign_sum[c] + BRANCH_W'(soft_bit[n]);
        else sign_sum[c] = sign_sum[c] - BRANCH_W'(soft_bit[n]);
      end
    end

    // Branch metric of each lane by group
    for (int i = 0; i < LANES; i++) begin
      branch_pos[i] = '0;
      branch_neg[i] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        old_state = {1'b0, VACS_GROUP_W'(g), LANE_IDX_W'(i)};
        if (group == VACS_GROUP_W'(g)) begin
          branch_pos[i] = sign_sum[vacs_code_word(old_state)];
          branch_neg[i] = sign_sum[~vacs_code_word(old_state)];
        end
      end
      lower_metric[i] = issue.va[i*LANE_W+:LANE_W];
      upper_metric[i] = issue.vb[i*LANE_W+:LANE_W];
    end

    // Candidates of new states 2j and 2j + 1
    for (int i = 0; i < LANES; i++) begin
      lower[2*i]   = lower_metric[i] + LANE_W'(branch_pos[i]);
      lower[2*i+1] = lower_metric[i] + LANE_W'(branch_neg[i]);
      upper[2*i]   = upper_metric[i] + LANE_W'(branch_neg[i]);
      upper[2*i+1] = upper_metric[i] + LANE_W'(branch_pos[i]);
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

// ============================================================================
// cas_turbo_acs.sv : turbo forward and backward add-compare-select
// ============================================================================
module cas_turbo_acs
  import cas_pkg::*;
  import cas_vector_pkg::*;
(
    input  logic      clk,
    input  logic      en,
    input  logic      sel,
    // Only the metrics, the LLR pair, the mask and the merge source are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  v_issue_t  issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output v_result_t result
);

  // --------------------------------------------------------------------------
  // Widths and trellis
  // --------------------------------------------------------------------------
  localparam int BRANCH_W = LANE_W + 1;
  localparam int PATH_W = LANE_W + 2;
  localparam int NORM_W = PATH_W + 1;

  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic signed [BRANCH_W-1:0] branch_t;
  typedef logic signed [PATH_W-1:0] path_t;
  typedef logic signed [NORM_W-1:0] norm_t;

  // --------------------------------------------------------------------------
  // Stage 1: branch metrics and path sums
  // --------------------------------------------------------------------------
  logic                  backward;
  lane_t                 metric     [STATES];
  branch_t               branch     [     2] [2];
  path_t                 path       [STATES] [2];
  logic    [STATE_W-1:0] from_state;
  logic                  from_input;
  logic    [STATE_W-1:0] to_state;

  always_comb begin
    backward = opcode(issue.op) == V1_ACSB;
    for (int state = 0; state < STATES; state++) begin
      metric[state] = issue.va[state*LANE_W+:LANE_W];
    end

    // Branch metric g(u, p) = u * Lsa + p * Lp
    branch[0][0] = '0;
    branch[0][1] = BRANCH_W'(lane_t'(issue.rs[LANE_W+:LANE_W]));
    branch[1][0] = BRANCH_W'(lane_t'(issue.rs[0+:LANE_W]));
    branch[1][1] = BRANCH_W'(lane_t'(issue.rs[0+:LANE_W])) +
        BRANCH_W'(lane_t'(issue.rs[LANE_W+:LANE_W]));

    // Candidate u of state lane n: forward from its predecessor with input u,
    // backward to its successor with input u
    for (int state = 0; state < STATES; state++) begin
      for (int u = 0; u < 2; u++) begin
        from_state = TRELLIS_PRED[state][u][STATE_W:1];
        from_input = TRELLIS_PRED[state][u][0];
        to_state   = trellis_next(STATE_W'(state), 1'(u));
        if (backward) begin
          path[state][u] = PATH_W'(metric[to_state]) +
              PATH_W'(branch[u][trellis_parity(STATE_W'(state), 1'(u))]);
        end else begin
          path[state][u] = PATH_W'(metric[from_state]) +
              PATH_W'(branch[from_input][trellis_parity(from_state, from_input)]);
        end
      end
    end
  end

  path_t             path_q [STATES][2];
  logic  [LANES-1:0] mask_q;
  logic  [ VLEN-1:0] old_q;

  always_ff @(posedge clk) begin
    if (en && sel) begin
      path_q <= path;
      mask_q <= issue.mask;
      old_q  <= issue.vd;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: compare-select, normalize to state 0, saturate
  // --------------------------------------------------------------------------
  path_t             survivor[STATES];
  norm_t             norm    [STATES];
  logic  [LANES-1:0] clip;
  lane_t             value   [STATES];

  always_comb begin
    for (int state = 0; state < STATES; state++) begin
      survivor[state] = (path_q[state][1] > path_q[state][0]) ? path_q[state][1] : path_q[state][0];
    end
    for (int state = 0; state < STATES; state++) begin
      norm[state] = NORM_W'(survivor[state]) - NORM_W'(survivor[0]);
      clip[state] = norm[state] != NORM_W'(lane_t'(norm[state][LANE_W-1:0]));
      value[state] = clip[state] ? (norm[state][NORM_W-1] ? LANE_MIN : LANE_MAX) :
          norm[state][LANE_W-1:0];
    end

    result = '0;
    for (int state = 0; state < STATES; state++) begin
      result.vd[state*LANE_W+:LANE_W] = mask_q[state] ? value[state] : old_q[state*LANE_W+:LANE_W];
    end
    result.sat[STK_TURBO] = |(clip & mask_q);
  end

endmodule

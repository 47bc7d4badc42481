// ============================================================================
// cas_turbo_ext.sv : turbo extrinsic LLR with two max trees
// ============================================================================
module cas_turbo_ext
  import cas_pkg::*;
  import cas_vector_pkg::*;
(
    input  logic      clk,
    input  logic      en,
    input  logic      sel,
    // Lsa, the lane mask and the accumulator pair are not used by VEXT
    /* verilator lint_off UNUSEDSIGNAL */
    input  v_issue_t  issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output v_result_t result
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int PATH_W = LANE_W + 2;
  localparam int DIFF_W = PATH_W + 1;
  localparam int HALF = STATES / 2;

  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic signed [PATH_W-1:0] path_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  function automatic path_t path_max(input path_t left, input path_t right);
    return (right > left) ? right : left;
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: path sums and the first compare-select level
  // --------------------------------------------------------------------------
  lane_t alpha      [STATES];
  lane_t beta       [STATES];
  lane_t parity_llr;
  path_t path       [     2] [STATES];
  path_t level1     [     2] [  HALF];

  always_comb begin
    parity_llr = issue.rs[LANE_W+:LANE_W];
    for (int state = 0; state < STATES; state++) begin
      alpha[state] = issue.va[state*LANE_W+:LANE_W];
      beta[state]  = issue.vb[state*LANE_W+:LANE_W];
    end
    for (int u = 0; u < 2; u++) begin
      for (int state = 0; state < STATES; state++) begin
        path[u][state] = PATH_W'(alpha[state]) + PATH_W'(beta[trellis_next(STATE_W'(state), 1'(u))])
            + (trellis_parity(STATE_W'(state), 1'(u)) ? PATH_W'(parity_llr) : '0);
      end
      for (int pair = 0; pair < HALF; pair++) begin
        level1[u][pair] = path_max(path[u][2*pair], path[u][2*pair+1]);
      end
    end
  end

  path_t                  level1_q[2][HALF];
  logic  [LANE_IDX_W-1:0] lane_q;
  logic                   write_q;
  logic  [      VLEN-1:0] old_q;

  always_ff @(posedge clk) begin
    if (en && sel) begin
      level1_q <= level1;
      lane_q   <= issue.op[PRED_LSB+:LANE_IDX_W];
      write_q  <= issue.tail[issue.op[PRED_LSB+:LANE_IDX_W]];
      old_q    <= issue.vd;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: two compare-select levels, difference, saturation
  // --------------------------------------------------------------------------
  path_t peak  [2];
  diff_t diff;
  logic  clip;
  lane_t value;

  always_comb begin
    for (int u = 0; u < 2; u++) begin
      peak[u] = path_max(path_max(level1_q[u][0], level1_q[u][1]),
                         path_max(level1_q[u][2], level1_q[u][3]));
    end
    diff  = DIFF_W'(peak[1]) - DIFF_W'(peak[0]);
    clip  = diff != DIFF_W'(lane_t'(diff[LANE_W-1:0]));
    value = clip ? (diff[DIFF_W-1] ? LANE_MIN : LANE_MAX) : diff[LANE_W-1:0];

    result    = '0;
    result.vd = old_q;
    if (write_q) result.vd[lane_q*LANE_W+:LANE_W] = value;
    result.sat[STK_TURBO] = clip && write_q;
  end

endmodule

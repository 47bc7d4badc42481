// ============================================================================
// cas_vmac.sv : V0 real and complex multiply-accumulate
// ============================================================================
module cas_vmac
  import cas_pkg::*;
  import cas_vector_pkg::*;
(
    input  logic      clk,
    input  logic      en,
    input  logic      sel,
    // The scalar operand and the tail are not MAC operands
    /* verilator lint_off UNUSEDSIGNAL */
    input  v_issue_t  issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output v_result_t result
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int PROD_W = 2 * LANE_W;
  localparam int SUM_W = ACC_W + 2;
  localparam int ROUND_SHIFT_W = F4_W;

  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // --------------------------------------------------------------------------
  // Form decode
  // --------------------------------------------------------------------------
  logic [OPC_W-1:0] opc;
  logic             accumulate;
  logic             subtract;
  logic             complex;
  logic             conjugate;
  logic             round;
  logic             from_pair;

  always_comb begin
    opc        = opcode(issue.op);
    accumulate = opc inside {V0_MAC, V0_MSU, V0_CMAC, V0_CMACJ};
    subtract   = opc == V0_MSU;
    complex    = opc inside {V0_CMUL, V0_CMAC, V0_CMULR, V0_CMULJ, V0_CMACJ};
    conjugate  = opc inside {V0_CMULJ, V0_CMACJ};
    round      = opc inside {V0_RND, V0_MULR, V0_CMULR};
    from_pair  = opc == V0_RND;
  end

  // --------------------------------------------------------------------------
  // Stage 1: sixteen products, selected per lane
  // --------------------------------------------------------------------------
  // Products stay separate until stage 2, so that no multiply and carry-propagate
  // add are in series in one stage. A negated term is inverted here and its
  // increment enters stage 2 as a carry.
  product_t             product_rr [LANES/2];
  product_t             product_ii [LANES/2];
  product_t             product_ri [LANES/2];
  product_t             product_ir [LANES/2];
  product_t             first_term [  LANES];
  product_t             second_term[  LANES];
  logic     [LANES-1:0] first_neg;
  logic     [LANES-1:0] second_neg;
  acc_t                 acc_in     [  LANES];

  always_comb begin
    for (int k = 0; k < LANES / 2; k++) begin
      product_rr[k] = lane_t'(issue.va[2*k*LANE_W+:LANE_W]) * lane_t'(issue.vb[2*k*LANE_W+:LANE_W]);
      product_ii[k] = lane_t'(issue.va[(2*k+1)*LANE_W+:LANE_W]) *
          lane_t'(issue.vb[(2*k+1)*LANE_W+:LANE_W]);
      product_ri[k] = lane_t'(issue.va[2*k*LANE_W+:LANE_W]) *
          lane_t'(issue.vb[(2*k+1)*LANE_W+:LANE_W]);
      product_ir[k] = lane_t'(issue.va[(2*k+1)*LANE_W+:LANE_W]) *
          lane_t'(issue.vb[2*k*LANE_W+:LANE_W]);
    end

    for (int k = 0; k < LANES / 2; k++) begin
      if (from_pair) begin
        first_term[2*k]    = '0;
        second_term[2*k]   = '0;
        first_neg[2*k]     = 1'b0;
        second_neg[2*k]    = 1'b0;
        first_term[2*k+1]  = '0;
        second_term[2*k+1] = '0;
        first_neg[2*k+1]   = 1'b0;
        second_neg[2*k+1]  = 1'b0;
      end else if (complex) begin
        first_term[2*k]    = product_rr[k];
        second_term[2*k]   = product_ii[k];
        first_neg[2*k]     = 1'b0;
        second_neg[2*k]    = !conjugate;
        first_term[2*k+1]  = conjugate ? product_ir[k] : product_ri[k];
        second_term[2*k+1] = conjugate ? product_ri[k] : product_ir[k];
        first_neg[2*k+1]   = 1'b0;
        second_neg[2*k+1]  = conjugate;
      end else begin
        first_term[2*k]    = product_rr[k];
        second_term[2*k]   = '0;
        first_neg[2*k]     = subtract;
        second_neg[2*k]    = 1'b0;
        first_term[2*k+1]  = product_ii[k];
        second_term[2*k+1] = '0;
        first_neg[2*k+1]   = subtract;
        second_neg[2*k+1]  = 1'b0;
      end
    end

    for (int lane = 0; lane < LANES; lane++) begin
      if (from_pair) begin
        acc_in[lane] = (lane < ACCS_PER_REG) ? issue.va[lane*ACC_W+:ACC_W] :
            issue.vb[(lane-ACCS_PER_REG)*ACC_W+:ACC_W];
      end else if (accumulate) begin
        acc_in[lane] = (lane < ACCS_PER_REG) ? issue.vd[lane*ACC_W+:ACC_W] :
            issue.vd1[(lane-ACCS_PER_REG)*ACC_W+:ACC_W];
      end else begin
        acc_in[lane] = '0;
      end
    end
  end

  product_t                     first_q      [LANES];
  product_t                     second_q     [LANES];
  logic     [        LANES-1:0] first_neg_q;
  logic     [        LANES-1:0] second_neg_q;
  acc_t                         acc_q        [LANES];
  logic                         round_q;
  logic     [ROUND_SHIFT_W-1:0] shift_q;
  logic     [        LANES-1:0] mask_q;
  logic     [         VLEN-1:0] old_q;
  logic     [         VLEN-1:0] old_odd_q;

  always_ff @(posedge clk) begin
    if (en && sel) begin
      for (int lane = 0; lane < LANES; lane++) begin
        first_q[lane]  <= first_neg[lane] ? ~first_term[lane] : first_term[lane];
        second_q[lane] <= second_neg[lane] ? ~second_term[lane] : second_term[lane];
        acc_q[lane]    <= acc_in[lane];
      end
      first_neg_q  <= first_neg;
      second_neg_q <= second_neg;
      round_q      <= round;
      shift_q      <= shift_field(issue.op);
      mask_q       <= issue.mask;
      old_q        <= issue.vd;
      old_odd_q    <= issue.vd1;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: one carry-propagate add, rounding and saturation
  // --------------------------------------------------------------------------
  sum_t              round_bias;
  sum_t              total      [LANES];
  sum_t              scaled     [LANES];
  acc_t              acc_value  [LANES];
  lane_t             lane_value [LANES];
  logic  [LANES-1:0] clip;

  always_comb begin
    round_bias = (shift_q == '0) ? '0 : sum_t'(1) <<< (shift_q - 1'b1);
    for (int lane = 0; lane < LANES; lane++) begin
      total[lane] = SUM_W'(acc_q[lane]) + SUM_W'(first_q[lane]) + SUM_W'(second_q[lane]) +
          SUM_W'(first_neg_q[lane]) + SUM_W'(second_neg_q[lane]) +
          (round_q ? round_bias : '0);
      scaled[lane] = total[lane] >>> shift_q;

      if (round_q) begin
        clip[lane] = scaled[lane] != SUM_W'(lane_t'(scaled[lane][LANE_W-1:0]));
        lane_value[lane] = clip[lane] ? (scaled[lane][SUM_W-1] ? LANE_MIN : LANE_MAX) :
            scaled[lane][LANE_W-1:0];
        acc_value[lane] = '0;
      end else begin
        clip[lane] = total[lane] != SUM_W'(acc_t'(total[lane][ACC_W-1:0]));
        acc_value[lane] = clip[lane] ? (total[lane][SUM_W-1] ? {1'b1, {(ACC_W - 1) {1'b0}}} :
            {1'b0, {(ACC_W - 1) {1'b1}}}) : total[lane][ACC_W-1:0];
        lane_value[lane] = '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lane merge
  // --------------------------------------------------------------------------
  always_comb begin
    result = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (round_q) begin
        result.vd[lane*LANE_W+:LANE_W] = mask_q[lane] ? lane_value[lane] :
            old_q[lane*LANE_W+:LANE_W];
      end else if (lane < ACCS_PER_REG) begin
        result.vd[lane*ACC_W+:ACC_W] = mask_q[lane] ? acc_value[lane] : old_q[lane*ACC_W+:ACC_W];
      end else begin
        result.vd1[(lane-ACCS_PER_REG)*ACC_W+:ACC_W] = mask_q[lane] ? acc_value[lane] :
            old_odd_q[(lane-ACCS_PER_REG)*ACC_W+:ACC_W];
      end
    end
    result.sat[STK_MAC] = |(clip & mask_q);
  end

endmodule

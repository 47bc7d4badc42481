// ============================================================================
// cas_vfft.sv : radix-4 FFT butterfly
// ============================================================================
module cas_vfft
  import cas_pkg::*;
  import cas_vector_pkg::*;
(
    input  logic      clk,
    input  logic      en,
    input  logic      sel,
    // The scalar operand and the tail are not butterfly operands
    /* verilator lint_off UNUSEDSIGNAL */
    input  v_issue_t  issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output v_result_t result
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int PART_W = LANE_W + 1;
  localparam int ROUND_W = LANE_W + 3;

  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [ROUND_W-1:0] round_t;

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  logic                half;
  logic                inverse;
  logic  [FFT_S_W-1:0] shift;
  lane_t               x0      [LANES];
  lane_t               x1      [LANES];
  lane_t               x2      [LANES];
  lane_t               x3      [LANES];

  always_comb begin
    half    = issue.op[FFT_HALF_BIT];
    inverse = issue.op[FFT_INVERSE_BIT];
    shift   = issue.op[F4_LSB+:FFT_S_W];
    for (int lane = 0; lane < LANES; lane++) begin
      x0[lane] = issue.va[lane*LANE_W+:LANE_W];
      x1[lane] = issue.vd[lane*LANE_W+:LANE_W];
      x2[lane] = issue.vb[lane*LANE_W+:LANE_W];
      x3[lane] = issue.vd1[lane*LANE_W+:LANE_W];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: sums, differences and rotation
  // --------------------------------------------------------------------------
  // R(b1) swaps the parts of an element and negates one of them. Both outputs
  // of a half are a sum or a difference, so the subtracted term is inverted
  // here and its increment enters stage 2 as a carry.
  part_t             a0           [LANES];
  part_t             a1           [LANES];
  part_t             b0           [LANES];
  part_t             b1           [LANES];
  part_t             first_term   [LANES];
  part_t             second_term  [LANES];
  logic  [LANES-1:0] second_carry;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      a0[lane] = PART_W'(x0[lane]) + PART_W'(x2[lane]);
      a1[lane] = PART_W'(x0[lane]) - PART_W'(x2[lane]);
      b0[lane] = PART_W'(x1[lane]) + PART_W'(x3[lane]);
      b1[lane] = PART_W'(x1[lane]) - PART_W'(x3[lane]);
    end

    for (int lane = 0; lane < LANES; lane++) begin
      second_carry[lane] = half ^ inverse ^ lane[0];
      first_term[lane]   = half ? ~b0[lane] : b0[lane];
      second_term[lane]  = second_carry[lane] ? ~b1[lane^1] : b1[lane^1];
    end
  end

  part_t               a0_q           [LANES];
  part_t               a1_q           [LANES];
  part_t               first_term_q   [LANES];
  part_t               second_term_q  [LANES];
  logic                first_carry_q;
  logic  [  LANES-1:0] second_carry_q;
  logic  [FFT_S_W-1:0] shift_q;
  logic  [  LANES-1:0] mask_q;

  always_ff @(posedge clk) begin
    if (en && sel) begin
      a0_q           <= a0;
      a1_q           <= a1;
      first_term_q   <= first_term;
      second_term_q  <= second_term;
      first_carry_q  <= half;
      second_carry_q <= second_carry;
      shift_q        <= shift;
      mask_q         <= issue.mask;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: output add, rounding, shift and saturation
  // --------------------------------------------------------------------------
  function automatic round_t rounded(input part_t base, input part_t term, input logic carry,
                                     input round_t bias, input logic [FFT_S_W-1:0] amount);
    round_t total;
    total = ROUND_W'(base) + ROUND_W'(term) + ROUND_W'(carry) + bias;
    return total >>> amount;
  endfunction

  function automatic logic clipped(input round_t value);
    return value != ROUND_W'(lane_t'(value[LANE_W-1:0]));
  endfunction

  function automatic lane_t saturated(input round_t value);
    if (!clipped(value)) return value[LANE_W-1:0];
    return value[ROUND_W-1] ? LANE_MIN : LANE_MAX;
  endfunction

  round_t             round_bias;
  round_t             first_out  [LANES];
  round_t             second_out [LANES];
  logic   [LANES-1:0] clip;

  always_comb begin
    round_bias = (shift_q == '0) ? '0 : round_t'(1) <<< (shift_q - 1'b1);
    for (int lane = 0; lane < LANES; lane++) begin
      first_out[lane] = rounded(a0_q[lane], first_term_q[lane], first_carry_q, round_bias, shift_q);
      second_out[lane] =
          rounded(a1_q[lane], second_term_q[lane], second_carry_q[lane], round_bias, shift_q);
      clip[lane] = clipped(first_out[lane]) || clipped(second_out[lane]);
    end

    // The pipe keeps the disabled lanes of both destinations
    result = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      result.vd[lane*LANE_W+:LANE_W]  = saturated(first_out[lane]);
      result.vd1[lane*LANE_W+:LANE_W] = saturated(second_out[lane]);
    end
    result.sat[STK_VALU] = |(clip & mask_q);
  end

endmodule

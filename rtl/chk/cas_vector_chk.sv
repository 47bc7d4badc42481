// ============================================================================
// cas_vector_chk.sv : vector slot issue and sticky-flag assertions
// ============================================================================
module cas_vector_chk
  import cas_pkg::*;
  import cas_vector_pkg::*;
#(
    parameter int SLOT = 0
) (
    input logic                             clk,
    input logic                             rst_in,
    input logic                             en,
    // Operand values are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input v_issue_t                         issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input v_result_t                        result,
    // V0 unit select and butterfly result, tied off and unread for V1
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [$bits(v0_unit_e)-1:0] v0_unit,
    input logic      [$bits(v0_unit_e)-1:0] v0_unit_q,
    input v_result_t                        fft_result
    /* verilator lint_on UNUSEDSIGNAL */
);

  // --------------------------------------------------------------------------
  // Reset gate
  // --------------------------------------------------------------------------
  // The slot has no reset of its own, so its checks follow the reset of
  // the stage that issues to it.
  logic rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (),
      .rst   (rst)
  );

  // --------------------------------------------------------------------------
  // Issue decode
  // --------------------------------------------------------------------------
  logic [     OPC_W-1:0] opc;
  logic                  mac_pair;
  logic [     LANES-1:0] enabled;
  logic [  STICKY_W-1:0] allowed;
  logic [LANE_IDX_W-1:0] ext_lane;

  always_comb begin
    opc      = opcode(issue.op);
    mac_pair = SLOT == 0 && opc inside {[V0_MUL : V0_CMACJ]};
    ext_lane = issue.op[PRED_LSB+:LANE_IDX_W];

    enabled  = issue.mask;
    if (opc == V_SEL) enabled = issue.tail;
    if (SLOT == 0 && opc == V0_EXT) enabled = issue.tail & (LANES'(1) << ext_lane);

    allowed = '0;
    if (is_alu_op(opc)) allowed[STK_VALU] = 1'b1;
    else if (SLOT == 0 && opc inside {[V0_MAC : V0_CMULR]}) allowed[STK_MAC] = 1'b1;
    else if (SLOT == 0 && opc == V0_EXT) allowed[STK_TURBO] = 1'b1;
    else if (SLOT == 0 && opc == V0_FFT4) allowed[STK_VALU] = 1'b1;
    else if (SLOT == 1 && opc inside {[V1_PACK8 : V1_UNPK4]}) allowed[STK_PACK] = 1'b1;
    else if (SLOT == 1 && opc inside {V1_ACSF, V1_ACSB}) allowed[STK_TURBO] = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_mac_even_destination :
  assert property (@(posedge clk) disable iff (rst)
      en && issue.valid && mac_pair |-> !issue.op[VD_LSB])
  else $error("MAC form issued with an odd destination");

  a_round_even_source :
  assert property (@(posedge clk) disable iff (rst)
      en && issue.valid && SLOT == 0 && opc == V0_RND |-> !issue.op[VA_LSB])
  else $error("VRND issued with an odd accumulator pair");

  // The slot has no reset, so each check starts from an issue that is captured
  a_sticky_enabled_lanes :
  assert property (@(posedge clk) disable iff (rst)
      en && issue.valid && enabled == '0 |=> result.sat == '0)
  else $error("sticky flag set with every lane disabled");

  a_sticky_own_flag :
  assert property (@(posedge clk) disable iff (rst) en && issue.valid |=> (result.sat & ~$past(
      allowed
  )) == '0)
  else $error("sticky flag outside the class of the operation");

  a_result_held :
  assert property (@(posedge clk) disable iff (rst) !en |=> $stable(result))
  else $error("result changed while EX1 was held");

  // --------------------------------------------------------------------------
  // VVACS
  // --------------------------------------------------------------------------
  localparam int VACS_DECISIONS = 2 * LANES;

  logic vacs_issue;

  assign vacs_issue = SLOT == 0 && en && issue.valid && opcode(issue.op) == V0_VACS;

  a_vacs_even_pair :
  assert property (@(posedge clk) disable iff (rst) vacs_issue |-> !issue.op[VD_LSB])
  else $error("VVACS issued with an odd destination pair");

  a_vacs_group_field :
  assert property (@(posedge clk) disable iff (rst) vacs_issue |-> !issue.op[PRED_LSB+VACS_GROUP_W])
  else $error("VVACS issued with bit 2 of its group field set");

  a_vacs_decision_upper_zero :
  assert property (@(posedge clk) disable iff (rst)
      vacs_issue |=> result.rd[XLEN-1:VACS_DECISIONS] == '0)
  else $error("VVACS decision word with a nonzero upper half");

  a_vacs_no_flag :
  assert property (@(posedge clk) disable iff (rst) vacs_issue |=> result.sat == '0)
  else $error("VVACS set a sticky flag");

  // --------------------------------------------------------------------------
  // VEXTR in V0
  // --------------------------------------------------------------------------
  logic                     extr_issue;
  logic signed [LANE_W-1:0] extr_lane;
  logic        [  XLEN-1:0] extr_value;

  always_comb begin
    extr_issue = SLOT == 0 && en && issue.valid && opc == V0_EXTR;
    extr_lane  = issue.va[issue.op[F4_LSB+:LANE_IDX_W]*LANE_W+:LANE_W];
    extr_value = XLEN'(extr_lane);
  end

  a_extr_form :
  assert property (@(posedge clk) disable iff (rst) extr_issue |-> !issue.op[F4_LSB+F4_W-1])
  else $error("VEXTR issued to V0 with f4 bit 3 set");

  a_extr_result :
  assert property (@(posedge clk) disable iff (rst) extr_issue |=> result.rd == $past(
      extr_value
  ) && result.sat == '0)
  else $error("VEXTR in V0 returned other than the sign-extended lane of va");

  // --------------------------------------------------------------------------
  // VFFT4 and the V0 unit select
  // --------------------------------------------------------------------------
  if (SLOT == 0) begin : g_v0_units
    // The flag is predicted from the exact outputs: rnd(z, s) leaves the 16-bit
    // range exactly when z lies outside [-2^(15+s) - h, 2^(15+s) - h - 1] with
    // h = 2^(s-1), so no rounded value is formed here.
    localparam int FFT_ELEMENTS = LANES / 2;

    logic               fft_issue;
    logic               fft_clip;
    int                 fft_high;
    int                 fft_low;
    int                 fft_x0      [LANES];
    int                 fft_x1      [LANES];
    int                 fft_x2      [LANES];
    int                 fft_x3      [LANES];
    int                 fft_a       [LANES];
    int                 fft_b       [LANES];
    int                 fft_rotated [LANES];
    int                 fft_first   [LANES];
    int                 fft_second  [LANES];
    logic [FFT_S_W-1:0] fft_shift;
    logic               fft_half;
    logic               fft_inverse;

    always_comb begin
      fft_issue   = en && issue.valid && opc == V0_FFT4;
      fft_half    = issue.op[FFT_HALF_BIT];
      fft_inverse = issue.op[FFT_INVERSE_BIT];
      fft_shift   = issue.op[F4_LSB+:FFT_S_W];
      fft_high    = (1 << (LANE_W - 1 + int'(fft_shift))) - 1;
      fft_low     = -(1 << (LANE_W - 1 + int'(fft_shift)));
      if (fft_shift != '0) begin
        fft_high = fft_high - (1 << (int'(fft_shift) - 1));
        fft_low  = fft_low - (1 << (int'(fft_shift) - 1));
      end

      for (int lane = 0; lane < LANES; lane++) begin
        fft_x0[lane] = int'(signed'(issue.va[lane*LANE_W+:LANE_W]));
        fft_x1[lane] = int'(signed'(issue.vd[lane*LANE_W+:LANE_W]));
        fft_x2[lane] = int'(signed'(issue.vb[lane*LANE_W+:LANE_W]));
        fft_x3[lane] = int'(signed'(issue.vd1[lane*LANE_W+:LANE_W]));
      end

      // R(b1) is (bi, -br) forward and (-bi, br) inverse
      for (int k = 0; k < FFT_ELEMENTS; k++) begin
        fft_rotated[2*k]   = fft_x1[2*k+1] - fft_x3[2*k+1];
        fft_rotated[2*k+1] = fft_x3[2*k] - fft_x1[2*k];
        if (fft_inverse) begin
          fft_rotated[2*k]   = -fft_rotated[2*k];
          fft_rotated[2*k+1] = -fft_rotated[2*k+1];
        end
      end

      fft_clip = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        fft_a[lane] = fft_x0[lane] + fft_x2[lane];
        fft_b[lane] = fft_x1[lane] + fft_x3[lane];
        if (fft_half) begin
          fft_first[lane]  = fft_a[lane] - fft_b[lane];
          fft_second[lane] = fft_x0[lane] - fft_x2[lane] - fft_rotated[lane];
        end else begin
          fft_first[lane]  = fft_a[lane] + fft_b[lane];
          fft_second[lane] = fft_x0[lane] - fft_x2[lane] + fft_rotated[lane];
        end
        if (issue.mask[lane] && (fft_first[lane] > fft_high || fft_first[lane] < fft_low ||
                                 fft_second[lane] > fft_high || fft_second[lane] < fft_low))
          fft_clip = 1'b1;
      end
    end

    a_fft_even_pairs :
    assert property (@(posedge clk) disable iff (rst)
        fft_issue |-> !issue.op[VD_LSB] && !issue.op[VA_LSB] && !issue.op[VB_LSB])
    else $error("VFFT4 issued with an odd register pair");

    a_fft_sticky :
    assert property (@(posedge clk) disable iff (rst) fft_issue |=> result.sat == STICKY_W'($past(
        fft_clip
    )) << STK_VALU)
    else $error("VFFT4 sticky flag differs from the saturation of its written parts");

    // Unit select and result mux
    a_v0_unit_known :
    assert property (@(posedge clk) disable iff (rst) en |-> v0_unit <= V0_UNIT_FFT)
    else $error("V0 unit select outside the defined units");

    a_v0_fft_select :
    assert property (@(posedge clk) disable iff (rst)
        en && issue.valid |-> (v0_unit == V0_UNIT_FFT) == (opc == V0_FFT4))
    else $error("VFFT4 unit select differs from the opcode");

    a_v0_unit_captured :
    assert property (@(posedge clk) disable iff (rst) en |=> v0_unit_q == $past(v0_unit))
    else $error("V0 result mux select differs from the issued unit");

    a_v0_fft_result_muxed :
    assert property (@(posedge clk) disable iff (rst)
        v0_unit_q == V0_UNIT_FFT |-> result == fft_result)
    else $error("VFFT4 result does not reach the slot result");

    // The butterfly stage registers move only on an issue to the unit itself
    a_v0_fft_held :
    assert property (@(posedge clk) disable iff (rst) !(en && v0_unit == V0_UNIT_FFT) |=> $stable(
        fft_result
    ))
    else $error("VFFT4 stage registers moved without an issue to the unit");

  end

endmodule

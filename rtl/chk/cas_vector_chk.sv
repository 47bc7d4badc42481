// ============================================================================
// cas_vector_chk.sv : vector slot issue and sticky-flag assertions
// ============================================================================
module cas_vector_chk
  import cas_pkg::*;
  import cas_vector_pkg::*;
#(
    parameter int SLOT = 0
) (
    input logic      clk,
    input logic      rst_in,
    input logic      en,
    // Operand values are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input v_issue_t  issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input v_result_t result
);

  // --------------------------------------------------------------------------
  // Reset gate
  // --------------------------------------------------------------------------
  // The slot has no reset of its own. Its checks wait for the first edge of
  // the reset of the stage that issues to it, because that reset is taken
  // from a register and starts at a random value. The flag is testbench
  // state, so it has an initial value.
  logic reset_seen_q = 1'b0;
  logic rst;

  always_ff @(posedge clk) begin
    if (rst_in) reset_seen_q <= 1'b1;
  end

  assign rst = rst_in || !reset_seen_q;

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

endmodule

// ============================================================================
// cas_vector_pkg.sv : vector slot fields, unit codes and trellis
// ============================================================================
package cas_vector_pkg;
  import cas_pkg::*;

  // The units, the slots and the checker each read a different subset
  /* verilator lint_off UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // V-format fields within v_issue_t.op
  // --------------------------------------------------------------------------
  localparam int OPC_LSB = 22;
  localparam int OPC_W = 6;
  localparam int VD_LSB = 17;
  localparam int VA_LSB = 12;
  localparam int VB_LSB = 7;
  localparam int F4_LSB = 3;
  localparam int F4_W = 4;
  localparam int PRED_LSB = 0;
  localparam int IMM10_LSB = 7;
  localparam int IMM10_W = 10;

  // VFFT4 use of f4
  localparam int FFT_S_W = 2;
  localparam int FFT_INVERSE_BIT = F4_LSB + 2;
  localparam int FFT_HALF_BIT = F4_LSB + 3;

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  localparam int LANE_W = 16;
  localparam int LANE_IDX_W = $clog2(LANES);
  localparam int ACC_W = 32;
  localparam int ELEM_W = 32;
  localparam int ELEMS = VLEN / ELEM_W;
  localparam int ACCS_PER_REG = VLEN / ACC_W;

  localparam logic signed [LANE_W-1:0] LANE_MAX = 16'sh7FFF;
  localparam logic signed [LANE_W-1:0] LANE_MIN = -16'sh8000;
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Units behind the slot result mux
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    V0_UNIT_ALU  = 3'd0,
    V0_UNIT_MAC  = 3'd1,
    V0_UNIT_EXT  = 3'd2,
    V0_UNIT_VACS = 3'd3,
    V0_UNIT_FFT  = 3'd4
  } v0_unit_e;

  typedef enum logic [1:0] {
    V1_UNIT_ALU  = 2'd0,
    V1_UNIT_PERM = 2'd1,
    V1_UNIT_PACK = 2'd2,
    V1_UNIT_ACS  = 2'd3
  } v1_unit_e;

  // Each takes the whole operation word and returns one field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [OPC_W-1:0] opcode(input logic [OPND_W-1:0] op);
    return op[OPC_LSB+:OPC_W];
  endfunction

  function automatic logic [F4_W-1:0] shift_field(input logic [OPND_W-1:0] op);
    return op[F4_LSB+:F4_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_alu_op(input logic [OPC_W-1:0] opc);
    return opc <= V_RMAXI;
  endfunction

  // --------------------------------------------------------------------------
  // Turbo trellis
  // --------------------------------------------------------------------------
  localparam int STATES = 8;
  localparam int STATE_W = 3;

  // Encoder state S = 4 s1 + 2 s2 + s3, feedback 1 + D^2 + D^3, feedforward 1 + D + D^3
  function automatic logic [STATE_W-1:0] trellis_next(input logic [STATE_W-1:0] state,
                                                      input logic u);
    logic feedback;
    feedback = u ^ state[1] ^ state[0];
    return {feedback, state[2], state[1]};
  endfunction

  function automatic logic trellis_parity(input logic [STATE_W-1:0] state, input logic u);
    logic feedback;
    feedback = u ^ state[1] ^ state[0];
    return feedback ^ state[2] ^ state[0];
  endfunction

  // Predecessor {state, input} of each next state, in order of ascending input
  typedef logic [STATES-1:0][1:0][STATE_W:0] pred_table_t;

  function automatic pred_table_t trellis_pred();
    pred_table_t table_out;
    for (int state = 0; state < STATES; state++) begin
      for (int u = 0; u < 2; u++) begin
        table_out[trellis_next(STATE_W'(state), 1'(u))][u] = {STATE_W'(state), 1'(u)};
      end
    end
    return table_out;
  endfunction

  // Read by the ACS unit alone, which the V0 slot does not hold
  /* verilator lint_off UNUSEDPARAM */
  localparam pred_table_t TRELLIS_PRED = trellis_pred();
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Viterbi code of rate 1/3, constraint length 7
  // --------------------------------------------------------------------------
  localparam int VACS_STATE_W = 6;
  localparam int VACS_GROUP_W = 2;
  localparam int VACS_CODE_BITS = 3;

  // State taps of generators 133, 171 and 165 (octal), newest input bit in bit 0
  localparam logic [VACS_CODE_BITS-1:0][VACS_STATE_W-1:0] VACS_TAP_MASK = {6'h2B, 6'h27, 6'h36};

  // Code bits of the transition from a state with input 0
  function automatic logic [VACS_CODE_BITS-1:0] vacs_code_word(
      input logic [VACS_STATE_W-1:0] state);
    for (int n = 0; n < VACS_CODE_BITS; n++) vacs_code_word[n] = ^(state & VACS_TAP_MASK[n]);
  endfunction

endpackage

// ============================================================================
// cas_lsu_pkg.sv : load-store unit fields, types and decode
// ============================================================================
package cas_lsu_pkg;
  import cas_pkg::*;

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam int WORD_W = 64;
  localparam int WORD_BYTES = WORD_W / 8;
  localparam int SPAN_WORDS = 3;
  localparam int SPAN_W = SPAN_WORDS * WORD_W;
  localparam int SPAN_BYTES = SPAN_WORDS * WORD_BYTES;
  localparam int VEC_BYTES = VLEN / 8;
  localparam int BANK_W = $clog2(DTCM_BANKS);
  localparam int OFFSET_W = $clog2(WORD_BYTES);
  localparam int SIZE_LOG_W = 3;
  localparam int PAGE_W = 4;
  localparam int LANE_W = VLEN / LANES;
  localparam int WINDOW_W = ADDR_W + 1;
  localparam int QPP_WORD_W = 4;

  // --------------------------------------------------------------------------
  // Syllable fields, as bit positions in ls_issue_t.op
  // --------------------------------------------------------------------------
  localparam int OPC_LSB = 22;
  localparam int RT_LSB = 17;
  localparam int AMODE_LSB = 10;
  localparam int IMM7_LSB = 3;
  localparam int IMM5_LSB = 5;
  localparam int CIMM_BIT = 4;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  legal;
    logic                  load;
    logic                  store;
    logic                  vec;
    logic                  pair;
    logic                  sign;
    logic                  qpp;
    logic                  readback;
    logic [SIZE_LOG_W-1:0] size_log;
  } ls_kind_t;

  // Load write-back information carried from EX2 to EX4
  typedef struct packed {
    logic                         load;
    logic                         ctrl;
    logic                         readback;
    logic                         gather;
    logic                         vec;
    logic                         pair;
    logic                         sign;
    logic [SIZE_LOG_W-1:0]        size_log;
    logic [4:0]                   rd;
    logic [5:0]                   offset;
    logic [LANES-1:0]             mask;
    logic [LANES-1:0][BANK_W-1:0] lane_bank;
    logic [VLEN-1:0]              old;
  } ld_info_t;

  // DTCM request of one slot, rows kept apart because ROW_W is a parameter
  typedef struct packed {
    logic [DTCM_BANKS-1:0]                  sel;
    logic [DTCM_BANKS-1:0][DTCM_HALVES-1:0] rd;
    logic [DTCM_BANKS-1:0][WORD_BYTES-1:0]  be;
    logic [DTCM_BANKS-1:0][WORD_W-1:0]      wdata;
  } bank_req_t;

  // --------------------------------------------------------------------------
  // Opcode decode
  // --------------------------------------------------------------------------
  function automatic ls_kind_t ls_kind(input logic [5:0] opcode);
    ls_kind_t kind;
    kind = '0;
    kind.legal = 1'b1;
    case (opcode)
      LS_LB: {kind.load, kind.sign, kind.size_log} = {1'b1, 1'b1, 3'd0};
      LS_LBU: {kind.load, kind.sign, kind.size_log} = {1'b1, 1'b0, 3'd0};
      LS_LH: {kind.load, kind.sign, kind.size_log} = {1'b1, 1'b1, 3'd1};
      LS_LHU: {kind.load, kind.sign, kind.size_log} = {1'b1, 1'b0, 3'd1};
      LS_LW: {kind.load, kind.size_log} = {1'b1, 3'd2};
      LS_LD: {kind.load, kind.pair, kind.size_log} = {1'b1, 1'b1, 3'd3};
      LS_VLD: {kind.load, kind.vec, kind.size_log} = {1'b1, 1'b1, 3'd4};
      LS_SB: {kind.store, kind.size_log} = {1'b1, 3'd0};
      LS_SH: {kind.store, kind.size_log} = {1'b1, 3'd1};
      LS_SW: {kind.store, kind.size_log} = {1'b1, 3'd2};
      LS_SD: {kind.store, kind.pair, kind.size_log} = {1'b1, 1'b1, 3'd3};
      LS_VST: {kind.store, kind.vec, kind.size_log} = {1'b1, 1'b1, 3'd4};
      LS_VLDQ: {kind.load, kind.vec, kind.qpp, kind.size_log} = {1'b1, 1'b1, 1'b1, 3'd4};
      LS_VSTQ: {kind.store, kind.vec, kind.qpp, kind.size_log} = {1'b1, 1'b1, 1'b1, 3'd4};
      // Readbacks take the load path with no memory access
      LS_QGETB, LS_QGETP, LS_QGETH: {kind.legal, kind.readback} = {1'b0, 1'b1};
      default: kind.legal = 1'b0;
    endcase
    return kind;
  endfunction

  // Bytes of a 16-byte access that are enabled, bit n for address + n
  function automatic logic [VEC_BYTES-1:0] enabled_bytes(
      input logic vec, input logic [SIZE_LOG_W-1:0] size_log, input logic [LANES-1:0] mask);
    logic [VEC_BYTES-1:0] bytes;
    if (vec) begin
      for (int lane = 0; lane < LANES; lane++) begin
        bytes[2*lane+:2] = {2{mask[lane]}};
      end
    end else begin
      case (size_log)
        3'd0:    bytes = VEC_BYTES'(16'h0001);
        3'd1:    bytes = VEC_BYTES'(16'h0003);
        3'd2:    bytes = VEC_BYTES'(16'h000F);
        default: bytes = VEC_BYTES'(16'h00FF);
      endcase
    end
    return bytes;
  endfunction

  // --------------------------------------------------------------------------
  // QPP engines
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    QOP_VLDQ = 3'd0,
    QOP_VSTQ = 3'd1,
    QOP_SETB = 3'd2,
    QOP_SETP = 3'd3,
    QOP_SETH = 3'd4,
    QOP_GETB = 3'd5,
    QOP_GETP = 3'd6,
    QOP_GETH = 3'd7
  } qpp_op_e;

  typedef struct packed {
    logic [ADDR_W-1:0]           base;
    logic [WINDOW_W-1:0]         last;
    logic [QPP_W-1:0]            k;
    logic [QPP_W-1:0]            e;
    logic [LANES-1:0][QPP_W-1:0] p;
    logic [LANES-1:0][QPP_W-1:0] h;
  } qpp_state_t;

  // Debug words of one engine
  localparam logic [QPP_WORD_W-1:0] QWORD_BASE = 4'd0;
  localparam logic [QPP_WORD_W-1:0] QWORD_KE = 4'd1;
  localparam logic [QPP_WORD_W-1:0] QWORD_P = 4'd2;
  localparam logic [QPP_WORD_W-1:0] QWORD_H = 4'd6;
  localparam int QWORD_LANE_WORDS = LANES / 2;
  localparam int QPP_HIGH_LSB = 16;

  function automatic logic is_qpp(input logic [5:0] opcode);
    return opcode >= LS_VLDQ && opcode <= LS_QGETH;
  endfunction

  function automatic qpp_op_e qpp_op(input logic [5:0] opcode);
    return qpp_op_e'(3'(opcode - LS_VLDQ));
  endfunction

  // Last byte of the window BASE .. BASE + 8K - 7, one bit wider than an
  // address so that it never wraps
  function automatic logic [WINDOW_W-1:0] window_end(input logic [ADDR_W-1:0] base,
                                                     input logic [QPP_W-1:0] k);
    return {1'b0, base} + WINDOW_W'({k, 3'b000}) - WINDOW_W'(7);
  endfunction

  // One lane step, at most one subtraction of K
  function automatic logic [QPP_W-1:0] lane_step(
      input logic [QPP_W-1:0] value, input logic [QPP_W-1:0] add, input logic [QPP_W-1:0] k);
    logic [QPP_W:0] sum;
    sum = {1'b0, value} + {1'b0, add};
    return (sum >= {1'b0, k}) ? QPP_W'(sum - {1'b0, k}) : QPP_W'(sum);
  endfunction

  function automatic logic [LANES-1:0][QPP_W-1:0] vector_lanes(input logic [VLEN-1:0] data);
    logic [LANES-1:0][QPP_W-1:0] lanes;
    for (int lane = 0; lane < LANES; lane++) begin
      lanes[lane] = data[lane*LANE_W+:QPP_W];
    end
    return lanes;
  endfunction

  function automatic logic [VLEN-1:0] lanes_vector(input logic [LANES-1:0][QPP_W-1:0] lanes);
    logic [VLEN-1:0] data;
    for (int lane = 0; lane < LANES; lane++) begin
      data[lane*LANE_W+:LANE_W] = LANE_W'(lanes[lane]);
    end
    return data;
  endfunction

  function automatic logic [31:0] pair_word(input logic [QPP_W-1:0] high,
                                            input logic [QPP_W-1:0] low);
    return {(QPP_HIGH_LSB - QPP_W)'(0), high, (QPP_HIGH_LSB - QPP_W)'(0), low};
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The stored window end is no debug word
  function automatic logic [31:0] qpp_word(input qpp_state_t state,
                                           input logic [QPP_WORD_W-1:0] word);
    logic [31:0] data;
    data = '0;
    if (word == QWORD_BASE) begin
      data = state.base;
    end else if (word == QWORD_KE) begin
      data = pair_word(state.e, state.k);
    end
    for (int pair = 0; pair < QWORD_LANE_WORDS; pair++) begin
      if (word == QWORD_P + QPP_WORD_W'(pair)) begin
        data = pair_word(state.p[2*pair+1], state.p[2*pair]);
      end
      if (word == QWORD_H + QPP_WORD_W'(pair)) begin
        data = pair_word(state.h[2*pair+1], state.h[2*pair]);
      end
    end
    return data;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Debug write of one word. BASE and K also renew the stored window end.
  function automatic qpp_state_t qpp_write(
      input qpp_state_t state, input logic [QPP_WORD_W-1:0] word, input logic [31:0] data);
    qpp_state_t next;
    next = state;
    if (word == QWORD_BASE) begin
      next.base = data;
    end else if (word == QWORD_KE) begin
      next.k = data[QPP_W-1:0];
      next.e = data[QPP_HIGH_LSB+:QPP_W];
    end
    if (word == QWORD_BASE || word == QWORD_KE) begin
      next.last = window_end(next.base, next.k);
    end
    for (int pair = 0; pair < QWORD_LANE_WORDS; pair++) begin
      if (word == QWORD_P + QPP_WORD_W'(pair)) begin
        next.p[2*pair]   = data[QPP_W-1:0];
        next.p[2*pair+1] = data[QPP_HIGH_LSB+:QPP_W];
      end
      if (word == QWORD_H + QPP_WORD_W'(pair)) begin
        next.h[2*pair]   = data[QPP_W-1:0];
        next.h[2*pair+1] = data[QPP_HIGH_LSB+:QPP_W];
      end
    end
    return next;
  endfunction

endpackage

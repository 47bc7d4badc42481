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
    logic [SIZE_LOG_W-1:0] size_log;
  } ls_kind_t;

  // Load write-back information carried from EX2 to EX4
  typedef struct packed {
    logic                  load;
    logic                  ctrl;
    logic                  vec;
    logic                  pair;
    logic                  sign;
    logic [SIZE_LOG_W-1:0] size_log;
    logic [4:0]            rd;
    logic [5:0]            offset;
    logic [LANES-1:0]      mask;
    logic [VLEN-1:0]       old;
  } ld_info_t;

  // DTCM request of one slot, rows kept apart because ROW_W is a parameter
  typedef struct packed {
    logic [DTCM_BANKS-1:0]                 sel;
    logic [DTCM_BANKS-1:0]                 rd;
    logic [DTCM_BANKS-1:0][WORD_BYTES-1:0] be;
    logic [DTCM_BANKS-1:0][WORD_W-1:0]     wdata;
  } bank_req_t;

  // --------------------------------------------------------------------------
  // Opcode decode
  // --------------------------------------------------------------------------
  function automatic ls_kind_t ls_kind(input logic [5:0] opcode);
    ls_kind_t kind;
    kind = '0;
    kind.legal = 1'b1;
    case (opcode)
      LS_LB:   {kind.load, kind.sign, kind.size_log} = {1'b1, 1'b1, 3'd0};
      LS_LBU:  {kind.load, kind.sign, kind.size_log} = {1'b1, 1'b0, 3'd0};
      LS_LH:   {kind.load, kind.sign, kind.size_log} = {1'b1, 1'b1, 3'd1};
      LS_LHU:  {kind.load, kind.sign, kind.size_log} = {1'b1, 1'b0, 3'd1};
      LS_LW:   {kind.load, kind.size_log} = {1'b1, 3'd2};
      LS_LD:   {kind.load, kind.pair, kind.size_log} = {1'b1, 1'b1, 3'd3};
      LS_VLD:  {kind.load, kind.vec, kind.size_log} = {1'b1, 1'b1, 3'd4};
      LS_SB:   {kind.store, kind.size_log} = {1'b1, 3'd0};
      LS_SH:   {kind.store, kind.size_log} = {1'b1, 3'd1};
      LS_SW:   {kind.store, kind.size_log} = {1'b1, 3'd2};
      LS_SD:   {kind.store, kind.pair, kind.size_log} = {1'b1, 1'b1, 3'd3};
      LS_VST:  {kind.store, kind.vec, kind.size_log} = {1'b1, 1'b1, 3'd4};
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

endpackage

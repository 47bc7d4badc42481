// ============================================================================
// cas_lsu_agu.sv : post-increment address generator and access range
// ============================================================================
module cas_lsu_agu
  import cas_pkg::*;
  import cas_lsu_pkg::*;
(
    input  logic [OPND_W-1:0] op,
    input  logic [ADDR_W-1:0] base,
    input  logic [      31:0] desc,
    input  logic [      31:0] inc,
    input  logic [ LANES-1:0] mask,
    output logic [ADDR_W-1:0] ptr,
    output logic [ADDR_W-1:0] first,
    output logic [ADDR_W-1:0] last,
    output logic              none
);

  localparam int HALF_W = 16;

  // verilator lint_off UNUSEDSIGNAL
  // Only the size and the vector flag of the shared decode matter here
  ls_kind_t              kind;
  // verilator lint_on UNUSEDSIGNAL
  amode_e                amode;
  logic     [ADDR_W-1:0] imm_step;
  logic     [ADDR_W-1:0] circ_step;

  assign kind = ls_kind(op[OPC_LSB+:6]);
  assign amode = amode_e'(op[AMODE_LSB+:2]);

  // --------------------------------------------------------------------------
  // Scaled immediates
  // --------------------------------------------------------------------------
  assign imm_step = ADDR_W'($signed(op[IMM7_LSB+:7])) << kind.size_log;
  assign circ_step = op[CIMM_BIT] ? ADDR_W'($signed(op[IMM5_LSB+:5])) << kind.size_log : inc;

  // --------------------------------------------------------------------------
  // Circular buffer, all three candidates in parallel
  // --------------------------------------------------------------------------
  logic [ADDR_W-1:0] buf_start;
  logic [ADDR_W-1:0] buf_len;
  logic [ADDR_W-1:0] buf_limit;
  logic [ADDR_W-1:0] circ_next;
  logic [ADDR_W-1:0] circ_back;
  logic [ADDR_W-1:0] circ_fwd;
  logic [ADDR_W-1:0] circ_ptr;

  assign buf_start = {base[ADDR_W-1:HALF_W], desc[HALF_W-1:0]};
  assign buf_len   = ADDR_W'(desc[ADDR_W-1:HALF_W]);
  assign buf_limit = buf_start + buf_len;
  assign circ_next = base + circ_step;
  assign circ_back = base + circ_step - buf_len;
  assign circ_fwd  = base + circ_step + buf_len;

  always_comb begin
    if (circ_next >= buf_limit) begin
      circ_ptr = circ_back;
    end else if (circ_next < buf_start) begin
      circ_ptr = circ_fwd;
    end else begin
      circ_ptr = circ_next;
    end
  end

  // --------------------------------------------------------------------------
  // Bit-reversed step
  // --------------------------------------------------------------------------
  logic [HALF_W-1:0] rev_base;
  logic [HALF_W-1:0] rev_step;
  logic [HALF_W-1:0] rev_sum;
  logic [HALF_W-1:0] brev_low;

  always_comb begin
    for (int bit_index = 0; bit_index < HALF_W; bit_index++) begin
      rev_base[bit_index] = base[HALF_W-1-bit_index];
      rev_step[bit_index] = inc[HALF_W-1-bit_index];
    end
    rev_sum = rev_base + rev_step;
    for (int bit_index = 0; bit_index < HALF_W; bit_index++) begin
      brev_low[bit_index] = rev_sum[HALF_W-1-bit_index];
    end
  end

  // --------------------------------------------------------------------------
  // New pointer
  // --------------------------------------------------------------------------
  always_comb begin
    case (amode)
      AM_IMM:  ptr = base + imm_step;
      AM_REG:  ptr = base + inc;
      AM_CIRC: ptr = circ_ptr;
      default: ptr = {base[ADDR_W-1:HALF_W], brev_low};
    endcase
  end

  // --------------------------------------------------------------------------
  // First and last enabled byte
  // --------------------------------------------------------------------------
  logic [2:0] low_lane;
  logic [2:0] high_lane;
  logic [3:0] first_offset;
  logic [3:0] last_offset;

  always_comb begin
    low_lane  = '0;
    high_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (mask[lane]) begin
        low_lane = 3'(lane);
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (mask[lane]) begin
        high_lane = 3'(lane);
      end
    end

    if (kind.vec) begin
      first_offset = {low_lane, 1'b0};
      last_offset  = {high_lane, 1'b1};
    end else begin
      first_offset = '0;
      last_offset  = 4'((1 << kind.size_log) - 1);
    end
  end

  assign first = base + ADDR_W'(first_offset);
  assign last  = base + ADDR_W'(last_offset);
  assign none  = kind.vec && !(|mask);

endmodule

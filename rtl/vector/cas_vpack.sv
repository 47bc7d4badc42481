// ============================================================================
// cas_vpack.sv : V1 soft-bit pack and unpack
// ============================================================================
module cas_vpack
  import cas_pkg::*;
  import cas_vector_pkg::*;
(
    input  logic      clk,
    input  logic      en,
    input  logic      sel,
    // The scalar operand, the tail and the accumulator pair are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  v_issue_t  issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output v_result_t result
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int VALUES = 2 * LANES;
  localparam int MAG_W = LANE_W + 1;
  localparam int SOFT_W = 8;
  localparam int MID_W = 6;
  localparam int NARROW_W = 4;
  localparam int SCALE_W = LANE_W + SOFT_W + (1 << F4_W);

  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic signed [SOFT_W-1:0] soft_t;
  typedef logic signed [SCALE_W-1:0] scale_t;

  logic [OPC_W-1:0] opc;
  logic [ F4_W-1:0] shift;
  logic             unpack;
  logic             group;
  int               width;

  always_comb begin
    opc    = opcode(issue.op);
    shift  = shift_field(issue.op);
    unpack = opc inside {V1_UNPK8, V1_UNPK6, V1_UNPK4};
    group  = issue.op[VB_LSB];
    unique case (opc)
      V1_PACK6, V1_UNPK6: width = MID_W;
      V1_PACK4, V1_UNPK4: width = NARROW_W;
      default:            width = SOFT_W;
    endcase
  end

  // --------------------------------------------------------------------------
  // Pack: round the magnitude, saturate symmetrically, restore the sign
  // --------------------------------------------------------------------------
  lane_t              x           [VALUES];
  logic  [VALUES-1:0] negative;
  logic  [VALUES-1:0] use_value;
  mag_t               half_step;
  mag_t               rounded     [VALUES];
  mag_t               limit;
  logic  [VALUES-1:0] pack_clip;
  soft_t              packed_value[VALUES];
  logic  [  VLEN-1:0] pack_word;

  always_comb begin
    half_step = (shift == '0) ? '0 : mag_t'(1) << (shift - 1'b1);
    limit     = mag_t'((1 << (width - 1)) - 1);
    pack_word = '0;
    for (int j = 0; j < VALUES; j++) begin
      x[j] = (j < LANES) ? issue.va[j*LANE_W+:LANE_W] : issue.vb[(j-LANES)*LANE_W+:LANE_W];
      negative[j] = x[j][LANE_W-1];
      use_value[j] = issue.mask[j%LANES];

      // |x| + h as one add: the increment of the negation enters as a carry
      rounded[j] = ((mag_t'(unsigned'(x[j] ^ {LANE_W{negative[j]}})) + mag_t'(negative[j]) +
                    half_step) >> shift);
      pack_clip[j] = use_value[j] && (rounded[j] > limit);
      if (!use_value[j]) begin
        packed_value[j] = '0;
      end else begin
        packed_value[j] = pack_clip[j] ? soft_t'(limit) : soft_t'(rounded[j]);
        if (negative[j]) packed_value[j] = -packed_value[j];
      end

      unique case (width)
        MID_W:    pack_word[j*MID_W+:MID_W] = packed_value[j][MID_W-1:0];
        NARROW_W: pack_word[j*NARROW_W+:NARROW_W] = packed_value[j][NARROW_W-1:0];
        default:  pack_word[j*SOFT_W+:SOFT_W] = packed_value[j];
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Unpack: sign-extend, scale, saturate
  // --------------------------------------------------------------------------
  soft_t              field       [LANES];
  scale_t             scaled      [LANES];
  logic   [LANES-1:0] unpack_clip;
  logic   [ VLEN-1:0] unpack_word;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      unique case (width)
        MID_W: begin
          field[lane] = soft_t'(signed'(issue.va[LANES*MID_W*group+MID_W*lane+:MID_W]));
        end
        NARROW_W: begin
          field[lane] = soft_t'(signed'(issue.va[LANES*NARROW_W*group+NARROW_W*lane+:NARROW_W]));
        end
        default: field[lane] = soft_t'(issue.va[LANES*SOFT_W*group+SOFT_W*lane+:SOFT_W]);
      endcase
      scaled[lane] = scale_t'(field[lane]) <<< shift;
      unpack_clip[lane] = issue.mask[lane] &&
          (scaled[lane] != scale_t'(lane_t'(scaled[lane][LANE_W-1:0])));
      if (!issue.mask[lane]) begin
        unpack_word[lane*LANE_W+:LANE_W] = issue.vd[lane*LANE_W+:LANE_W];
      end else if (unpack_clip[lane]) begin
        unpack_word[lane*LANE_W+:LANE_W] = scaled[lane][SCALE_W-1] ? LANE_MIN : LANE_MAX;
      end else begin
        unpack_word[lane*LANE_W+:LANE_W] = scaled[lane][LANE_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1 result register
  // --------------------------------------------------------------------------
  v_result_t next;

  always_comb begin
    next               = '0;
    next.vd            = unpack ? unpack_word : pack_word;
    next.sat[STK_PACK] = unpack ? |unpack_clip : |pack_clip;
  end

  always_ff @(posedge clk) begin
    if (en && sel) result <= next;
  end

endmodule

// ============================================================================
// cas_decode_pkg.sv : decode-local types and helpers
// ============================================================================
package cas_decode_pkg;
  import cas_pkg::*;

  // --------------------------------------------------------------------------
  // Slots and ports
  // --------------------------------------------------------------------------
  localparam int SLOTS = 5;
  localparam int SLOT_S = 0;
  localparam int SLOT_LS0 = 1;
  localparam int SLOT_LS1 = 2;
  localparam int SLOT_V0 = 3;
  localparam int SLOT_V1 = 4;

  localparam int SR_PORTS = 3;
  localparam int VR_PORTS = 4;
  localparam int PR_PORTS = 2;

  // Scalar write ports, also the trace order
  // Every port is named even where the code indexes from the first of a pair
  /* verilator lint_off UNUSEDPARAM */
  localparam int SW_S = 0;
  localparam int SW_V0 = 1;
  localparam int SW_V1 = 2;
  localparam int SW_PINC0 = 3;
  localparam int SW_PINC1 = 4;
  localparam int SW_LD0 = 5;
  localparam int SW_LD1 = 6;
  localparam int SW_LD0_HI = 7;
  localparam int SW_LD1_HI = 8;
  localparam int SW_PORTS = 9;

  // Vector write ports
  localparam int VW_V0 = 0;
  localparam int VW_V0_HI = 1;
  localparam int VW_V1 = 2;
  localparam int VW_LD0 = 3;
  localparam int VW_LD1 = 4;
  localparam int VW_PORTS = 5;

  // Predicate write ports
  localparam int PW_S = 0;
  localparam int PW_V0 = 1;
  localparam int PW_V1 = 2;
  localparam int PW_PORTS = 3;
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // VVACS operands
  // --------------------------------------------------------------------------
  localparam int VACS_UPPER_OFFSET = 4;
  localparam int VACS_VA_LIMIT = NUM_VREGS - VACS_UPPER_OFFSET;
  localparam int VACS_PRED_MBZ = 2;

  // --------------------------------------------------------------------------
  // One decoded syllable
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                     present;
    logic                     legal;
    logic [OPND_W-1:0]        op;
    logic [SR_PORTS-1:0]      sr_en;
    logic [SR_PORTS-1:0][4:0] sr_addr;
    logic [VR_PORTS-1:0]      vr_en;
    logic [VR_PORTS-1:0][4:0] vr_addr;
    logic [PR_PORTS-1:0]      pr_en;
    logic [PR_PORTS-1:0][2:0] pr_addr;
    logic                     sw_en;
    logic                     sw_slow;
    logic [4:0]               sw_addr;
    logic                     ld_en;
    logic                     ld_vec;
    logic                     ld_pair;
    logic [4:0]               ld_addr;
    logic                     vw_en;
    logic                     vw_pair;
    logic [4:0]               vw_addr;
    logic                     pw_en;
    logic                     pw_slow;
    logic [2:0]               pw_addr;
    logic                     sticky_w;
    logic                     sticky_r;
    logic                     vd_merge;
    logic                     keep_pair;
  } slot_dec_t;

  // --------------------------------------------------------------------------
  // Bundle state carried from DE through EX2
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    logic [ADDR_W-1:0]     pc;
    logic [ADDR_W-1:0]     next_pc;
    logic [ADDR_W-1:0]     fallthrough;
    logic [LANES-1:0]      tail;
    logic                  fetch_fault;
    logic                  fetch_error;
    logic                  illegal;
    logic                  privileged;
    logic                  bp_hit;
    slot_dec_t [SLOTS-1:0] slot;
  } bundle_t;

  // Register-file write port
  typedef struct packed {
    logic        we;
    logic [4:0]  addr;
    logic [31:0] data;
  } sw_port_t;

  typedef struct packed {
    logic            we;
    logic [4:0]      addr;
    logic [VLEN-1:0] data;
  } vw_port_t;

  typedef struct packed {
    logic             we;
    logic [2:0]       addr;
    logic [LANES-1:0] data;
  } pw_port_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [NUM_SREGS-1:0] reg_bit(input logic en, input logic [4:0] addr);
    reg_bit = en ? (NUM_SREGS'(1) << addr) : '0;
  endfunction

  function automatic logic [NUM_SREGS-1:0] reg_pair(input logic en, input logic pair,
                                                    input logic [4:0] addr);
    reg_pair = reg_bit(en, addr) | reg_bit(en && pair, addr | 5'd1);
  endfunction

  function automatic logic [NUM_PREGS-1:0] preg_bit(input logic en, input logic [2:0] addr);
    preg_bit = en ? (NUM_PREGS'(1) << addr) : '0;
  endfunction

  // Scalar registers read by one slot
  // The set helpers read a few fields of a whole syllable record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NUM_SREGS-1:0] s_reads(input slot_dec_t d);
    s_reads = '0;
    for (int p = 0; p < SR_PORTS; p++) s_reads |= reg_bit(d.sr_en[p], d.sr_addr[p]);
  endfunction

  function automatic logic [NUM_VREGS-1:0] v_reads(input slot_dec_t d);
    v_reads = '0;
    for (int p = 0; p < VR_PORTS; p++) v_reads |= reg_bit(d.vr_en[p], d.vr_addr[p]);
  endfunction

  function automatic logic [NUM_PREGS-1:0] p_reads(input slot_dec_t d);
    p_reads = '0;
    for (int p = 0; p < PR_PORTS; p++) p_reads |= preg_bit(d.pr_en[p], d.pr_addr[p]);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Rank of a load-store fault cause, lower is taken first
  localparam int CAUSE_RANK_W = 4;
  localparam logic [CAUSE_RANK_W-1:0] CAUSE_RANK_NONE = '1;

  function automatic logic [CAUSE_RANK_W-1:0] ls_cause_rank(input cause_e cause);
    case (cause)
      CAUSE_PRIVILEGED:   ls_cause_rank = 4'd0;
      CAUSE_MISALIGNED:   ls_cause_rank = 4'd1;
      CAUSE_QPP_FAULT:    ls_cause_rank = 4'd2;
      CAUSE_LOAD_FAULT:   ls_cause_rank = 4'd3;
      CAUSE_STORE_FAULT:  ls_cause_rank = 4'd4;
      CAUSE_MMIO_FAULT:   ls_cause_rank = 4'd5;
      CAUSE_MPU_CONFLICT: ls_cause_rank = 4'd6;
      default:            ls_cause_rank = 4'd7;
    endcase
  endfunction

endpackage

// ============================================================================
// cas_mpu_lookup_sva.sv : simulation copy of the lookup containment properties
// ============================================================================
module cas_mpu_lookup_sva
  import cas_pkg::*;
#(
    parameter int GRAN_W = 26,
    parameter string PORT_NAME = "port"
) (
    input logic                                         clk,
    input logic                                         rst,
    input logic                                         enable,
    input logic        [MPU_REGIONS-1:0]                rgn_en,
    input logic        [MPU_REGIONS-1:0][   GRAN_W-1:0] rgn_first,
    input logic        [MPU_REGIONS-1:0][   GRAN_W-1:0] rgn_last,
    input logic        [MPU_REGIONS-1:0][          2:0] rgn_sup,
    input logic        [MPU_REGIONS-1:0][3*DOMAINS-1:0] rgn_user,
    input logic                                         valid,
    input logic        [     ADDR_W-1:0]                addr_first,
    input logic        [     ADDR_W-1:0]                addr_last,
    input logic                                         window,
    input mpu_access_e                                  access,
    input logic                                         priv,
    input logic        [   DOMAIN_W-1:0]                domain,
    input logic                                         allow
);

  localparam int GRAN_LSB = ADDR_W - GRAN_W;
  localparam int RANGE_BYTES = 16;

  // ==========================================================================
  // Byte-wise reference
  // ==========================================================================
  // Whether a region is enabled, grants the access and holds the granule
  function automatic logic region_holds(int region, logic [GRAN_W-1:0] granule);
    logic [2:0] rights;
    logic       granted;
    rights = priv ? rgn_sup[region] : rgn_user[region][3*domain+:3];
    case (access)
      MPU_READ:  granted = rights[0];
      MPU_WRITE: granted = rights[1];
      MPU_EXEC:  granted = rights[2];
      default:   granted = 1'b0;
    endcase
    return rgn_en[region] && granted && granule >= rgn_first[region] &&
        granule <= rgn_last[region];
  endfunction

  function automatic logic byte_covered(logic [GRAN_W-1:0] granule);
    logic covered;
    covered = 1'b0;
    for (int region = 0; region < MPU_REGIONS; region++) begin
      if (region_holds(region, granule)) begin
        covered = 1'b1;
      end
    end
    return covered;
  endfunction

  // One enabled region that grants the access holds both granules
  function automatic logic one_region(logic [GRAN_W-1:0] first_granule,
                                      logic [GRAN_W-1:0] last_granule);
    logic held;
    held = 1'b0;
    for (int region = 0; region < MPU_REGIONS; region++) begin
      if (region_holds(region, first_granule) && region_holds(region, last_granule)) begin
        held = 1'b1;
      end
    end
    return held;
  endfunction

  logic [ADDR_W-1:0] span;
  logic              wraps;
  logic              short;
  logic              all_covered;
  logic              first_ok;
  logic              last_ok;
  logic              window_ok;
  logic [GRAN_W-1:0] first_granule;
  logic [GRAN_W-1:0] last_granule;

  assign span          = addr_last - addr_first;
  assign wraps         = addr_last < addr_first;
  assign short         = span < ADDR_W'(RANGE_BYTES);
  assign first_granule = addr_first[ADDR_W-1:GRAN_LSB];
  assign last_granule  = addr_last[ADDR_W-1:GRAN_LSB];
  assign first_ok      = byte_covered(first_granule);
  assign last_ok       = byte_covered(last_granule);
  assign window_ok     = !wraps && one_region(first_granule, last_granule);

  // Every byte of the range, not only the two ends
  always_comb begin
    all_covered = 1'b1;
    for (int offset = 0; offset < RANGE_BYTES; offset++) begin
      logic [GRAN_W-1:0] granule;
      granule = GRAN_W'((addr_first + ADDR_W'(offset)) >> GRAN_LSB);
      if (ADDR_W'(offset) <= span && !byte_covered(granule)) begin
        all_covered = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_allow_contained :
  assert property (@(posedge clk) disable iff (rst)
      valid && enable && short && !window && allow |-> !wraps && all_covered)
  else
    $error(
        "%s allowed %h..%h with a byte outside every granting region",
        PORT_NAME,
        addr_first,
        addr_last
    );

  a_deny_exact :
  assert property (@(posedge clk) disable iff (rst)
      valid && enable && short && !window && !allow |-> wraps || !first_ok || !last_ok)
  else $error("%s denied %h..%h although every byte is covered", PORT_NAME, addr_first, addr_last);

  a_window_exact :
  assert property (@(posedge clk) disable iff (rst) valid && enable && window |-> allow == window_ok)
  else
    $error(
        "%s window %h..%h answered against the one-region rule", PORT_NAME, addr_first, addr_last
    );

  a_disabled_allows :
  assert property (@(posedge clk) disable iff (rst) !(valid && enable) |-> allow)
  else $error("%s denied while the MPU is disabled or the port idle", PORT_NAME);

  // ==========================================================================
  // Exercise counts
  // ==========================================================================
  int unsigned count_allow;
  int unsigned count_deny;
  int unsigned count_two_granules;

  always_ff @(posedge clk) begin
    if (!rst && valid && enable && short && !window) begin
      if (allow) count_allow <= count_allow + 1;
      else count_deny <= count_deny + 1;
      if (addr_first[ADDR_W-1:GRAN_LSB] != addr_last[ADDR_W-1:GRAN_LSB]) begin
        count_two_granules <= count_two_granules + 1;
      end
    end
  end

  final begin
    $display("SVA-HITS cas_mpu_lookup_%s allowed %0d", PORT_NAME, count_allow);
    $display("SVA-HITS cas_mpu_lookup_%s denied %0d", PORT_NAME, count_deny);
    $display("SVA-HITS cas_mpu_lookup_%s two_granules %0d", PORT_NAME, count_two_granules);
  end

endmodule

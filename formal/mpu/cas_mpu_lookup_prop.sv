// ============================================================================
// cas_mpu_lookup_prop.sv : containment proof harness for one MPU lookup
// ============================================================================
module cas_mpu_lookup_prop
  import cas_pkg::*;
#(
    parameter int GRAN_W = 26
) (
    input logic                                         clk,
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
    input logic        [     ADDR_W-1:0]                probe
);

  localparam int GRAN_LSB = ADDR_W - GRAN_W;
  localparam int RANGE_BYTES = 16;

  // ==========================================================================
  // Lookup
  // ==========================================================================
  logic allow;

  cas_mpu_if port_if ();

  assign port_if.valid      = valid;
  assign port_if.addr_first = addr_first;
  assign port_if.addr_last  = addr_last;
  assign port_if.window     = window;
  assign port_if.access     = access;
  assign port_if.priv       = priv;
  assign port_if.domain     = domain;
  assign allow              = port_if.allow;

  cas_mpu_lookup #(
      .GRAN_W(GRAN_W),
      .WINDOW(1'b1)
  ) u_lookup (
      .enable   (enable),
      .rgn_en   (rgn_en),
      .rgn_first(rgn_first),
      .rgn_last (rgn_last),
      .rgn_sup  (rgn_sup),
      .rgn_user (rgn_user),
      .port     (port_if)
  );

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
  logic              probe_in_range;
  logic              first_ok;
  logic              last_ok;
  logic              probe_ok;
  logic              window_ok;
  logic [GRAN_W-1:0] first_granule;
  logic [GRAN_W-1:0] last_granule;

  assign span           = addr_last - addr_first;
  assign wraps          = addr_last < addr_first;
  assign probe_in_range = probe >= addr_first && probe <= addr_last;
  assign first_granule  = addr_first[ADDR_W-1:GRAN_LSB];
  assign last_granule   = addr_last[ADDR_W-1:GRAN_LSB];
  assign first_ok       = byte_covered(first_granule);
  assign last_ok        = byte_covered(last_granule);
  assign probe_ok       = byte_covered(probe[ADDR_W-1:GRAN_LSB]);
  assign window_ok      = !wraps && one_region(first_granule, last_granule);

  // ==========================================================================
  // Environment
  // ==========================================================================
  // A window may be of any length
  always_comb begin
    assume (window || span < ADDR_W'(RANGE_BYTES));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The byte-wise statement is proved in two tasks. The lookup allows exactly
  // when its first and last byte are covered, and every byte in between shares
  // a granule with one of them. The probe stands for any byte of the range.
`ifdef GRANULE_LEMMA
  a_two_granules :
  assert property (@(posedge clk) window || wraps || !probe_in_range ||
      probe[ADDR_W-1:GRAN_LSB] == addr_first[ADDR_W-1:GRAN_LSB] ||
      probe[ADDR_W-1:GRAN_LSB] == addr_last[ADDR_W-1:GRAN_LSB]);
`else
  a_allow_contained :
  assert property (@(posedge clk)
      !valid || !enable || window || !allow || (!wraps && first_ok && last_ok));

  a_deny_exact :
  assert property (@(posedge clk)
      !valid || !enable || window || allow || wraps || !first_ok || !last_ok);

  a_window_exact :
  assert property (@(posedge clk) !valid || !enable || !window || allow == window_ok);

  a_window_bytes :
  assert property (@(posedge clk)
      !valid || !enable || !window || !allow || !probe_in_range || probe_ok);

  a_disabled_allows :
  assert property (@(posedge clk) (enable && valid) || allow);
`endif

endmodule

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
  assign port_if.access     = access;
  assign port_if.priv       = priv;
  assign port_if.domain     = domain;
  assign allow              = port_if.allow;

  cas_mpu_lookup #(
      .GRAN_W(GRAN_W)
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
  // A byte is covered if an enabled region holds its granule and grants the access
  function automatic logic byte_covered(logic [GRAN_W-1:0] granule);
    logic covered;
    covered = 1'b0;
    for (int region = 0; region < MPU_REGIONS; region++) begin
      logic [2:0] rights;
      logic       granted;
      rights = priv ? rgn_sup[region] : rgn_user[region][3*domain+:3];
      case (access)
        MPU_READ:  granted = rights[0];
        MPU_WRITE: granted = rights[1];
        MPU_EXEC:  granted = rights[2];
        default:   granted = 1'b0;
      endcase
      if (rgn_en[region] && granted && granule >= rgn_first[region] &&
          granule <= rgn_last[region]) begin
        covered = 1'b1;
      end
    end
    return covered;
  endfunction

  logic [ADDR_W-1:0] span;
  logic              wraps;
  logic              probe_in_range;
  logic              first_ok;
  logic              last_ok;

  assign span           = addr_last - addr_first;
  assign wraps          = addr_last < addr_first;
  assign probe_in_range = probe >= addr_first && probe <= addr_last;
  assign first_ok       = byte_covered(addr_first[ADDR_W-1:GRAN_LSB]);
  assign last_ok        = byte_covered(addr_last[ADDR_W-1:GRAN_LSB]);

  // ==========================================================================
  // Environment
  // ==========================================================================
  always_comb begin
    assume (span < ADDR_W'(RANGE_BYTES));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The byte-wise statement is proved in two tasks. The lookup allows exactly
  // when its first and last byte are covered, and every byte in between shares
  // a granule with one of them. The probe stands for any byte of the range.
`ifdef GRANULE_LEMMA
  a_two_granules :
  assert property (@(posedge clk) wraps || !probe_in_range ||
      probe[ADDR_W-1:GRAN_LSB] == addr_first[ADDR_W-1:GRAN_LSB] ||
      probe[ADDR_W-1:GRAN_LSB] == addr_last[ADDR_W-1:GRAN_LSB]);
`else
  a_allow_contained :
  assert property (@(posedge clk) !valid || !enable || !allow || (!wraps && first_ok && last_ok));

  a_deny_exact :
  assert property (@(posedge clk) !valid || !enable || allow || wraps || !first_ok || !last_ok);

  a_disabled_allows :
  assert property (@(posedge clk) (enable && valid) || allow);
`endif

endmodule

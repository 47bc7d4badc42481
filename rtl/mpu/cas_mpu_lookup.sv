// ============================================================================
// cas_mpu_lookup.sv : region match and permission of one lookup port
// ============================================================================
module cas_mpu_lookup
  import cas_pkg::*;
#(
    parameter int GRAN_W = 26,
    parameter bit WINDOW = 1'b0
) (
    input logic                                           enable,
    input logic          [MPU_REGIONS-1:0]                rgn_en,
    input logic          [MPU_REGIONS-1:0][   GRAN_W-1:0] rgn_first,
    input logic          [MPU_REGIONS-1:0][   GRAN_W-1:0] rgn_last,
    input logic          [MPU_REGIONS-1:0][          2:0] rgn_sup,
    input logic          [MPU_REGIONS-1:0][3*DOMAINS-1:0] rgn_user,
          cas_mpu_if.mpu                                  port
);

  localparam int GRAN_LSB = ADDR_W - GRAN_W;

  // An access spans at most two granules, so the granules of its first and
  // last byte cover every byte between them.
  logic [     GRAN_W-1:0] first_gran;
  logic [     GRAN_W-1:0] last_gran;
  logic [MPU_REGIONS-1:0] grants;
  logic [MPU_REGIONS-1:0] first_ok;
  logic [MPU_REGIONS-1:0] last_ok;

  assign first_gran = port.addr_first[ADDR_W-1:GRAN_LSB];
  assign last_gran  = port.addr_last[ADDR_W-1:GRAN_LSB];

  always_comb begin
    for (int region = 0; region < MPU_REGIONS; region++) begin
      logic [2:0] rights;
      rights = port.priv ? rgn_sup[region] : rgn_user[region][3*port.domain+:3];
      case (port.access)
        MPU_READ:  grants[region] = rgn_en[region] && rights[0];
        MPU_WRITE: grants[region] = rgn_en[region] && rights[1];
        MPU_EXEC:  grants[region] = rgn_en[region] && rights[2];
        default:   grants[region] = 1'b0;
      endcase
      first_ok[region] = grants[region] && first_gran >= rgn_first[region] &&
          first_gran <= rgn_last[region];
      last_ok[region] = grants[region] && last_gran >= rgn_first[region] &&
          last_gran <= rgn_last[region];
    end
  end

  // A window may span many granules, so one region must hold both its ends
  logic window;
  logic covered;

  assign window = WINDOW && port.window;
  assign covered = window ? |(first_ok & last_ok) : |first_ok && |last_ok;

  // A range that wraps past the top of the address space is refused
  assign port.allow = !port.valid || !enable || (port.addr_last >= port.addr_first && covered);

endmodule

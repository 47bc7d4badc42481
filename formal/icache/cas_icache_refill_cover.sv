// ============================================================================
// cas_icache_refill_cover.sv : a refill dropped while its read is on the bus
// ============================================================================
// Bound into the refill slots for the proof's cover task: an invalidation
// that drops a slot whose read the bus has taken and whose data is still to
// come.
module cas_icache_refill_cover
  import cas_pkg::*;
#(
    parameter int STATE_W = 3
) (
    input logic                               clk,
    input logic                               rst,
    input logic [IC_HALVES-1:0]               drop,
    input logic [IC_HALVES-1:0][STATE_W-1:0]  state_q
);

  // Slot state of a read taken by the bus, as cas_icache_refill numbers it
  localparam logic [STATE_W-1:0] DATA = 3'd3;

  logic [IC_HALVES-1:0] drop_data;

  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      drop_data[h] = drop[h] && state_q[h] == DATA;
    end
  end

  c_inv_read_out :
  cover property (@(posedge clk) !rst && drop_data != '0);

endmodule

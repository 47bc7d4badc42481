// ============================================================================
// cas_icache_cover.sv : states that the cache proof must reach
// ============================================================================
// Bound into the cache for the proof's cover task. Each cover is one clocked
// expression. The cover task runs to the depth of the bounded proof less
// two, so every state covered here is followed by the cycle in which F2
// takes the line and the bounded proof checks it.
module cas_icache_cover
  import cas_pkg::*;
  import cas_fetch_pkg::*;
#(
    parameter int SETS = 2
) (
    input logic                                            clk,
    input logic                                            rst,
    input logic [IC_HALVES-1:0][LINE_ADDR_W-1:0]           half_line,
    input logic [IC_HALVES-1:0]                            need,
    input logic [IC_HALVES-1:0]                            cacheable,
    input logic [IC_HALVES-1:0][    IC_WAYS-1:0]           way_hit,
    input logic [IC_HALVES-1:0]                            ready,
    input logic [IC_HALVES-1:0]                            forward,
    input logic [IC_HALVES-1:0][    IC_WAYS-1:0][SETS-1:0] valid_q,
    input logic [    IC_WAYS-1:0]                          inv_way,
    input logic [LINE_ADDR_W-1:0]                          inv_target_q
);

  localparam int SET_W = $clog2(SETS);

  // A hit read from one way of a set whose other way holds another valid line
  logic [IC_HALVES-1:0][IC_WAYS-1:0] hit_beside;
  // An invalidation of one way of a set whose other way stays valid
  logic [  IC_WAYS-1:0]              inv_beside;
  // A needed line answered from a full line buffer
  logic                              forwarded;

  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      for (int w = 0; w < IC_WAYS; w++) begin
        hit_beside[h][w] = need[h] && cacheable[h] && ready[h] && !forward[h] && way_hit[h][w] &&
            valid_q[h][1-w][half_line[h][1+:SET_W]];
      end
    end
    for (int w = 0; w < IC_WAYS; w++) begin
      inv_beside[w] = inv_way[w] && !inv_way[1-w] &&
          valid_q[inv_target_q[0]][1-w][inv_target_q[1+:SET_W]];
    end
    forwarded     = |(need & cacheable & forward);
  end

  c_hit_even_way0 :
  cover property (@(posedge clk) !rst && hit_beside[0][0]);
  c_hit_even_way1 :
  cover property (@(posedge clk) !rst && hit_beside[0][1]);
  c_hit_odd_way0 :
  cover property (@(posedge clk) !rst && hit_beside[1][0]);
  c_hit_odd_way1 :
  cover property (@(posedge clk) !rst && hit_beside[1][1]);
  c_forward :
  cover property (@(posedge clk) !rst && forwarded);
  c_inv_way0_beside_way1 :
  cover property (@(posedge clk) !rst && inv_beside[0]);
  c_inv_way1_beside_way0 :
  cover property (@(posedge clk) !rst && inv_beside[1]);

endmodule

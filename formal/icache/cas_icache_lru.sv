// ============================================================================
// cas_icache_lru.sv : replacement of the least recently used way
// ============================================================================
// Bound into the cache for the proof and for its simulation copy on the cache
// bench. The checker keeps, for every half and
// set, the way last installed or hit, as the lookups and installs show them,
// and a line installed into a set whose two ways are both valid must replace
// the other way. The property is one clocked expression, so the proof and a
// simulator read the same text.
module cas_icache_lru
  import cas_pkg::*;
  import cas_fetch_pkg::*;
#(
    parameter int SETS = 2
) (
    input logic                                                      clk,
    input logic                                                      rst,
    input logic [IC_HALVES-1:0][LINE_ADDR_W-1:0]                     half_line,
    input logic [IC_HALVES-1:0]                                      need,
    input logic [IC_HALVES-1:0]                                      cacheable,
    input logic [IC_HALVES-1:0][    IC_WAYS-1:0]                     way_hit,
    input logic [IC_HALVES-1:0]                                      ready,
    input logic [IC_HALVES-1:0]                                      forward,
    input logic [IC_HALVES-1:0][    IC_WAYS-1:0][         SETS-1:0]  valid_q,
    input logic [IC_HALVES-1:0]                                      install,
    input logic [IC_HALVES-1:0]                                      install_way,
    input logic [IC_HALVES-1:0][$clog2(SETS)-1:0]                    install_set
);

  localparam int SET_W = $clog2(SETS);

  logic [IC_HALVES-1:0][SETS-1:0] used_q;
  logic [IC_HALVES-1:0]           full_install;
  logic [IC_HALVES-1:0]           wrong_victim;

  always_ff @(posedge clk) begin
    if (rst) begin
      used_q <= '1;
    end else begin
      for (int h = 0; h < IC_HALVES; h++) begin
        if (install[h]) begin
          used_q[h][install_set[h]] <= install_way[h];
        end else if (need[h] && cacheable[h] && ready[h] && !forward[h]) begin
          used_q[h][half_line[h][1+:SET_W]] <= way_hit[h][1];
        end
      end
    end
  end

  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      full_install[h] = install[h] && valid_q[h][0][install_set[h]] &&
          valid_q[h][1][install_set[h]];
      wrong_victim[h] = full_install[h] && install_way[h] == used_q[h][install_set[h]];
    end
  end

  a_lru_victim :
  assert property (@(posedge clk) rst || wrong_victim == '0);

`ifdef FORMAL
  // Replacements of each way, the one of way 1 after a hit in way 0
  logic [IC_HALVES-1:0] victim_way0;
  logic [IC_HALVES-1:0] victim_way1;

  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      victim_way0[h] = full_install[h] && used_q[h][install_set[h]];
      victim_way1[h] = full_install[h] && !used_q[h][install_set[h]];
    end
  end

  c_victim_way0 :
  cover property (@(posedge clk) !rst && victim_way0 != '0);
  c_victim_way1 :
  cover property (@(posedge clk) !rst && victim_way1 != '0);
`else
  // Exercise count for the simulation copy
  int count_full;

  initial count_full = 0;

  always @(posedge clk) begin
    if (!rst && full_install != '0) count_full++;
  end

  final $display("SVA-HITS cas_icache_lru full_install %0d", count_full);
`endif

endmodule

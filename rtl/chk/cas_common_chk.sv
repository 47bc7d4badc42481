// ============================================================================
// cas_common_chk.sv : address range check of a RAM port
// ============================================================================
module cas_common_chk #(
    parameter int DEPTH = 2048
) (
    input logic                     clk,
    input logic                     access,
    input logic [$clog2(DEPTH)-1:0] addr
);

  a_addr_in_range :
  assert property (@(posedge clk) access |-> int'(addr) < DEPTH)
  else $error("RAM access at %0d, past the depth of %0d", addr, DEPTH);

endmodule

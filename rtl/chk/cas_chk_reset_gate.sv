// ============================================================================
// cas_chk_reset_gate.sv : holds a checker off until its first reset
// ============================================================================
module cas_chk_reset_gate (
    input  logic clk,
    input  logic rst_in,
    output logic seen,
    output logic rst
);

  // A reset taken from a register, such as the core reset, starts at a random
  // value, so the checks wait for its first edge. The flag is testbench state,
  // so it has an initial value.
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_in) reset_seen_q <= 1'b1;
  end

  assign seen = reset_seen_q;
  assign rst  = rst_in || !reset_seen_q;

endmodule

// ============================================================================
// cas_prf.sv : predicate register file, p0 fixed
// ============================================================================
module cas_prf
  import cas_pkg::*;
#(
    parameter int READS  = 7,
    parameter int WRITES = 3
) (
    input  logic                         clk,
    input  logic                         rst,
    input  logic [ READS-1:0][      2:0] raddr,
    output logic [ READS-1:0][LANES-1:0] rdata,
    input  logic [WRITES-1:0]            we,
    input  logic [WRITES-1:0][      2:0] waddr,
    input  logic [WRITES-1:0][LANES-1:0] wdata
);

  logic [NUM_PREGS-1:0][LANES-1:0] regs;

  // p0 is not stored, writes to it are dropped
  assign regs[0] = '1;

  for (genvar r = 1; r < NUM_PREGS; r++) begin : g_reg
    logic             hit;
    logic [LANES-1:0] value;

    always_comb begin
      hit   = 1'b0;
      value = '0;
      for (int w = 0; w < WRITES; w++) begin
        if (we[w] && waddr[w] == 3'(r)) begin
          hit = 1'b1;
          value |= wdata[w];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        regs[r] <= '0;
      end else if (hit) begin
        regs[r] <= value;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < READS; p++) rdata[p] = regs[raddr[p]];
  end

endmodule

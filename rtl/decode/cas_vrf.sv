// ============================================================================
// cas_vrf.sv : vector register file in flops
// ============================================================================
module cas_vrf
  import cas_pkg::*;
#(
    parameter int READS  = 9,
    parameter int WRITES = 5
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic [ READS-1:0][     4:0] raddr,
    output logic [ READS-1:0][VLEN-1:0] rdata,
    input  logic [WRITES-1:0]           we,
    input  logic [WRITES-1:0][     4:0] waddr,
    input  logic [WRITES-1:0][VLEN-1:0] wdata
);

  logic [NUM_VREGS-1:0][VLEN-1:0] regs;

  // Writes, never two to one register in a cycle
  for (genvar r = 0; r < NUM_VREGS; r++) begin : g_reg
    logic            hit;
    logic [VLEN-1:0] value;

    always_comb begin
      hit   = 1'b0;
      value = '0;
      for (int w = 0; w < WRITES; w++) begin
        if (we[w] && waddr[w] == 5'(r)) begin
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

  // Reads
  always_comb begin
    for (int p = 0; p < READS; p++) rdata[p] = regs[raddr[p]];
  end

endmodule

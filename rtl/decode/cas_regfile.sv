// ============================================================================
// cas_regfile.sv : multi-port register file in flops
// ============================================================================
module cas_regfile #(
    parameter  int DEPTH      = 32,
    parameter  int WIDTH      = 32,
    parameter  int READS      = 2,
    parameter  int WRITES     = 1,
    parameter  bit FIXED_ONES = 1'b0,
    localparam int ADDR_W     = $clog2(DEPTH)
) (
    input  logic                          clk,
    input  logic                          rst,
    input  logic [ READS-1:0][ADDR_W-1:0] raddr,
    output logic [ READS-1:0][ WIDTH-1:0] rdata,
    input  logic [WRITES-1:0]             we,
    input  logic [WRITES-1:0][ADDR_W-1:0] waddr,
    input  logic [WRITES-1:0][ WIDTH-1:0] wdata
);

  localparam int FIRST = FIXED_ONES ? 1 : 0;

  logic [DEPTH-1:0][WIDTH-1:0] regs;

  // Entry 0 of a file with fixed ones is not stored, and writes to it are dropped
  if (FIXED_ONES) begin : g_fixed
    assign regs[0] = '1;
  end

  // Writes, never two to one register in a cycle
  for (genvar r = FIRST; r < DEPTH; r++) begin : g_reg
    logic             hit;
    logic [WIDTH-1:0] value;

    always_comb begin
      hit   = 1'b0;
      value = '0;
      for (int w = 0; w < WRITES; w++) begin
        if (we[w] && waddr[w] == ADDR_W'(r)) begin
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

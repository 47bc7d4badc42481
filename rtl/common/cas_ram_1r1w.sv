// ============================================================================
// cas_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================
module cas_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

`ifdef CAS_ASAP7_MACROS

  // --------------------------------------------------------------------------
  // ASAP7 macro
  // --------------------------------------------------------------------------
  if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ({WIDTH{1'b1}})
    );
  end else begin : g_no_macro
    $error("cas_ram_1r1w: no ASAP7 macro of %0d x %0d", DEPTH, WIDTH);
  end

`else

  // --------------------------------------------------------------------------
  // Behavioural model
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

`endif

endmodule

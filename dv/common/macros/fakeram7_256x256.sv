// ============================================================================
// fakeram7_256x256.sv : simulation model of the ASAP7 macro
// ============================================================================
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem[256];

`ifdef CAS_TB_RAM_FILL
  // Arbitrary contents at power-up
  `include "cas_ram_fill.svh"
`endif

  // A write also reads the old word, so rd_out changes on every access.
  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem[addr_in];
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end
  end

endmodule

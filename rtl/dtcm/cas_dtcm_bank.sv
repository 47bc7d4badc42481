// ============================================================================
// cas_dtcm_bank.sv : one DTCM bank with read-modify-write
// ============================================================================
module cas_dtcm_bank
  import cas_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             access,
    input  logic [ROW_W-1:0] row,
    input  logic             rd,
    input  logic [      7:0] be,
    input  logic [     63:0] wdata,
    output logic             busy,
    output logic [     63:0] rdata
);

  // --------------------------------------------------------------------------
  // Macro geometry
  // --------------------------------------------------------------------------
  localparam int HALVES = 2;
  localparam int HALF_W = 32;
  localparam int HALF_BYTES = HALF_W / 8;
  localparam int MACRO_DEPTH = 2048;
  localparam int MACRO_W = 39;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int SPARE_W = MACRO_W - HALF_W;

  // --------------------------------------------------------------------------
  // Access kind
  // --------------------------------------------------------------------------
  logic [HALVES-1:0] half_full;
  logic [HALVES-1:0] half_partial;
  logic              write_any;
  logic              merge;
  logic              direct;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      half_full[h]    = &be[h*HALF_BYTES+:HALF_BYTES];
      half_partial[h] = |be[h*HALF_BYTES+:HALF_BYTES] && !half_full[h];
    end
    write_any = |be;
    merge     = write_any && (rd || |half_partial);
    direct    = write_any && !merge;
  end

  // --------------------------------------------------------------------------
  // Write phase of a read-modify-write
  // --------------------------------------------------------------------------
  logic             pending_q;
  logic [ROW_W-1:0] row_q;
  logic [      7:0] be_q;
  logic [     63:0] wdata_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= access && merge;
    end
  end

  always_ff @(posedge clk) begin
    if (access && merge) begin
      row_q   <= row;
      be_q    <= be;
      wdata_q <= wdata;
    end
  end

  assign busy = pending_q;

  // --------------------------------------------------------------------------
  // Macros
  // --------------------------------------------------------------------------
  // A write granted just before reset still completes its second cycle, because
  // the requester already saw its grant.
  logic [HALVES-1:0]                   macro_ce;
  logic [HALVES-1:0]                   macro_we;
  logic [HALVES-1:0][MACRO_ADDR_W-1:0] macro_addr;
  logic [HALVES-1:0][     MACRO_W-1:0] macro_wdata;
  logic [HALVES-1:0][     MACRO_W-1:0] macro_rdata;
  logic [HALVES-1:0][      HALF_W-1:0] merged;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      for (int b = 0; b < HALF_BYTES; b++) begin
        merged[h][b*8+:8] = be_q[h*HALF_BYTES+b] ? wdata_q[(h*HALF_BYTES+b)*8+:8] :
            macro_rdata[h][b*8+:8];
      end

      if (pending_q) begin
        macro_ce[h]    = |be_q[h*HALF_BYTES+:HALF_BYTES];
        macro_we[h]    = 1'b1;
        macro_addr[h]  = MACRO_ADDR_W'(row_q);
        macro_wdata[h] = {{SPARE_W{1'b0}}, merged[h]};
      end else if (direct) begin
        macro_ce[h]    = access && half_full[h];
        macro_we[h]    = 1'b1;
        macro_addr[h]  = MACRO_ADDR_W'(row);
        macro_wdata[h] = {{SPARE_W{1'b0}}, wdata[h*HALF_W+:HALF_W]};
      end else begin
        macro_ce[h]    = access && (rd || merge);
        macro_we[h]    = 1'b0;
        macro_addr[h]  = MACRO_ADDR_W'(row);
        macro_wdata[h] = '0;
      end
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    cas_ram_sp #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(MACRO_W)
    ) u_ram (
        .clk  (clk),
        .ce   (macro_ce[h]),
        .we   (macro_we[h]),
        .addr (macro_addr[h]),
        .wdata(macro_wdata[h]),
        .rdata(macro_rdata[h])
    );
    assign rdata[h*HALF_W+:HALF_W] = macro_rdata[h][HALF_W-1:0];
  end

endmodule

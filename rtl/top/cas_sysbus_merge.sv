// ============================================================================
// cas_sysbus_merge.sv : cache refills beside the DMA on the system bus
// ============================================================================
module cas_sysbus_merge
  import cas_pkg::*;
(
    input logic                clk,
    input logic                rst,
          cas_sysbus_if.slave  dma,
          cas_refill_if.merge  refill,
          cas_sysbus_if.master sys
);

  localparam logic [2:0] REFILL_LEN = 3'd3;

  // --------------------------------------------------------------------------
  // Read requests
  // --------------------------------------------------------------------------
  // A refill goes ahead of a DMA read that is not yet on the bus. A request
  // shown in the last cycle and not taken stays until it is taken, as the bus
  // requires.
  logic shown_q;
  logic shown_refill_q;
  logic pick_refill;

  assign pick_refill = shown_q ? shown_refill_q : refill.ar_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      shown_q        <= 1'b0;
      shown_refill_q <= 1'b0;
    end else begin
      shown_q        <= sys.ar_valid && !sys.ar_ready;
      shown_refill_q <= pick_refill;
    end
  end

  assign sys.ar_valid    = pick_refill ? refill.ar_valid : dma.ar_valid;
  assign sys.ar_addr     = pick_refill ? refill.ar_addr : dma.ar_addr;
  assign sys.ar_id       = pick_refill ? SYS_ID_REFILL : dma.ar_id;
  assign sys.ar_len      = pick_refill ? REFILL_LEN : dma.ar_len;
  assign sys.ar_prot     = pick_refill ? {1'b1, 1'b0, refill.ar_priv} : dma.ar_prot;
  assign refill.ar_ready = pick_refill && sys.ar_ready;
  assign dma.ar_ready    = !pick_refill && sys.ar_ready;

  // --------------------------------------------------------------------------
  // Read data, routed by ID
  // --------------------------------------------------------------------------
  logic to_refill;

  assign to_refill      = sys.r_id == SYS_ID_REFILL;

  assign refill.r_valid = sys.r_valid && to_refill;
  assign refill.r_data  = sys.r_data;
  assign refill.r_last  = sys.r_last;
  assign refill.r_err   = sys.r_err;

  assign dma.r_valid    = sys.r_valid && !to_refill;
  assign dma.r_id       = sys.r_id;
  assign dma.r_data     = sys.r_data;
  assign dma.r_last     = sys.r_last;
  assign dma.r_err      = sys.r_err;

  // --------------------------------------------------------------------------
  // Writes, the DMA's alone
  // --------------------------------------------------------------------------
  assign sys.aw_valid   = dma.aw_valid;
  assign sys.aw_addr    = dma.aw_addr;
  assign sys.aw_id      = dma.aw_id;
  assign sys.aw_len     = dma.aw_len;
  assign sys.aw_prot    = dma.aw_prot;
  assign dma.aw_ready   = sys.aw_ready;

  assign sys.w_valid    = dma.w_valid;
  assign sys.w_data     = dma.w_data;
  assign sys.w_last     = dma.w_last;
  assign dma.w_ready    = sys.w_ready;

  assign dma.b_valid    = sys.b_valid;
  assign dma.b_id       = sys.b_id;
  assign dma.b_err      = sys.b_err;

  // A burst held by the bridge, refills included, keeps MPU writes waiting
  assign dma.held       = sys.held;

endmodule

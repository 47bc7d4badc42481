// ============================================================================
// cas_dtcm.sv : data TCM banks, crossbar and arbiter
// ============================================================================
module cas_dtcm
  import cas_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M
) (
    input  logic                                  clk,
    input  logic                                  rst,
           cas_dtcm_if.arbiter                    ls0,
           cas_dtcm_if.arbiter                    ls1,
           cas_dtcm_if.arbiter                    dma,
           cas_dtcm_if.arbiter                    host,
    input  arb_cfg_t                              cfg,
    output logic               [NUM_REQ-1:0]      urgent,
    output logic               [NUM_REQ-1:0][7:0] wait_cycles
);

  localparam int DATA_W = 64;
  localparam int BE_W = DATA_W / 8;
  localparam int WAIT_W = 8;

  // --------------------------------------------------------------------------
  // Requester ports
  // --------------------------------------------------------------------------
  logic [   NUM_REQ-1:0]                             req;
  logic [   NUM_REQ-1:0][DTCM_BANKS-1:0]             bank_sel;
  logic [   NUM_REQ-1:0][DTCM_BANKS-1:0][ ROW_W-1:0] row;
  logic [   NUM_REQ-1:0][DTCM_BANKS-1:0]             rd;
  logic [   NUM_REQ-1:0][DTCM_BANKS-1:0][  BE_W-1:0] be;
  logic [   NUM_REQ-1:0][DTCM_BANKS-1:0][DATA_W-1:0] wdata;
  logic [   NUM_REQ-1:0]                             gnt;
  logic [   NUM_REQ-1:0]                             rvalid_q;
  logic [DTCM_BANKS-1:0][    DATA_W-1:0]             bank_rdata;

  assign req[REQ_LS0]       = ls0.req;
  assign bank_sel[REQ_LS0]  = ls0.bank_sel;
  assign row[REQ_LS0]       = ls0.row;
  assign rd[REQ_LS0]        = ls0.rd;
  assign be[REQ_LS0]        = ls0.be;
  assign wdata[REQ_LS0]     = ls0.wdata;
  assign ls0.gnt            = gnt[REQ_LS0];
  assign ls0.rvalid         = rvalid_q[REQ_LS0];
  assign ls0.rdata          = bank_rdata;

  assign req[REQ_LS1]       = ls1.req;
  assign bank_sel[REQ_LS1]  = ls1.bank_sel;
  assign row[REQ_LS1]       = ls1.row;
  assign rd[REQ_LS1]        = ls1.rd;
  assign be[REQ_LS1]        = ls1.be;
  assign wdata[REQ_LS1]     = ls1.wdata;
  assign ls1.gnt            = gnt[REQ_LS1];
  assign ls1.rvalid         = rvalid_q[REQ_LS1];
  assign ls1.rdata          = bank_rdata;

  assign req[REQ_DMA]       = dma.req;
  assign bank_sel[REQ_DMA]  = dma.bank_sel;
  assign row[REQ_DMA]       = dma.row;
  assign rd[REQ_DMA]        = dma.rd;
  assign be[REQ_DMA]        = dma.be;
  assign wdata[REQ_DMA]     = dma.wdata;
  assign dma.gnt            = gnt[REQ_DMA];
  assign dma.rvalid         = rvalid_q[REQ_DMA];
  assign dma.rdata          = bank_rdata;

  assign req[REQ_HOST]      = host.req;
  assign bank_sel[REQ_HOST] = host.bank_sel;
  assign row[REQ_HOST]      = host.row;
  assign rd[REQ_HOST]       = host.rd;
  assign be[REQ_HOST]       = host.be;
  assign wdata[REQ_HOST]    = host.wdata;
  assign host.gnt           = gnt[REQ_HOST];
  assign host.rvalid        = rvalid_q[REQ_HOST];
  assign host.rdata         = bank_rdata;

  // --------------------------------------------------------------------------
  // Arbiter
  // --------------------------------------------------------------------------
  logic [DTCM_BANKS-1:0] bank_busy;

  cas_dtcm_arb #(
      .WAIT_W(WAIT_W)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (req),
      .bank_sel   (bank_sel),
      .bank_busy  (bank_busy),
      .cfg        (cfg),
      .gnt        (gnt),
      .urgent     (urgent),
      .wait_cycles(wait_cycles)
  );

  // --------------------------------------------------------------------------
  // Read valid
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      rvalid_q <= '0;
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        rvalid_q[r] <= gnt[r] && |(bank_sel[r] & rd[r]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Crossbar
  // --------------------------------------------------------------------------
  logic [DTCM_BANKS-1:0][NUM_REQ-1:0] owner;
  logic [DTCM_BANKS-1:0]              bank_access;
  logic [DTCM_BANKS-1:0][  ROW_W-1:0] bank_row;
  logic [DTCM_BANKS-1:0]              bank_rd;
  logic [DTCM_BANKS-1:0][   BE_W-1:0] bank_be;
  logic [DTCM_BANKS-1:0][ DATA_W-1:0] bank_wdata;

  always_comb begin
    for (int b = 0; b < DTCM_BANKS; b++) begin
      bank_row[b]   = '0;
      bank_rd[b]    = 1'b0;
      bank_be[b]    = '0;
      bank_wdata[b] = '0;
      for (int r = 0; r < NUM_REQ; r++) begin
        owner[b][r] = gnt[r] && bank_sel[r][b];
        bank_row[b] |= owner[b][r] ? row[r][b] : '0;
        bank_rd[b] |= owner[b][r] && rd[r][b];
        bank_be[b] |= owner[b][r] ? be[r][b] : '0;
        bank_wdata[b] |= owner[b][r] ? wdata[r][b] : '0;
      end
      bank_access[b] = |owner[b];
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_bank
    cas_dtcm_bank #(
        .ROW_W(ROW_W)
    ) u_bank (
        .clk   (clk),
        .rst   (rst),
        .access(bank_access[b]),
        .row   (bank_row[b]),
        .rd    (bank_rd[b]),
        .be    (bank_be[b]),
        .wdata (bank_wdata[b]),
        .busy  (bank_busy[b]),
        .rdata (bank_rdata[b])
    );
  end

endmodule

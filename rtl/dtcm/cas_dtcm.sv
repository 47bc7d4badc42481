// ============================================================================
// cas_dtcm.sv : data TCM banks, crossbar, arbiter and error log
// ============================================================================
module cas_dtcm
  import cas_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M
) (
    input  logic                                  clk,
    input  logic                                  rst,
    // The core reset, at which a waiting load-store request may end. Only
    // the bound checker reads it.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                  ls_rst,
    /* verilator lint_on UNUSEDSIGNAL */
           cas_dtcm_if.arbiter                    ls0,
           cas_dtcm_if.arbiter                    ls1,
           cas_dtcm_if.arbiter                    dma,
           cas_dtcm_if.arbiter                    host,
    input  arb_cfg_t                              cfg,
    output logic               [NUM_REQ-1:0]      urgent,
    output logic               [NUM_REQ-1:0][7:0] wait_cycles,
           cas_regbus_if.slave                    ecc_rb,
    input  logic                                  mpu_lock,
    output logic                                  ecc_corrected,
    output logic                                  ecc_uncorrectable,
    output logic                                  ecc_pending
);

  localparam int DATA_W = 64;
  localparam int BE_W = DATA_W / 8;
  localparam int WAIT_W = 8;

  // --------------------------------------------------------------------------
  // Requester ports
  // --------------------------------------------------------------------------
  logic [   NUM_REQ-1:0]                                  req;
  logic [   NUM_REQ-1:0][DTCM_BANKS-1:0]                  bank_sel;
  logic [   NUM_REQ-1:0][DTCM_BANKS-1:0][      ROW_W-1:0] row;
  logic [   NUM_REQ-1:0][DTCM_BANKS-1:0][DTCM_HALVES-1:0] rd;
  logic [   NUM_REQ-1:0][DTCM_BANKS-1:0][       BE_W-1:0] be;
  logic [   NUM_REQ-1:0][DTCM_BANKS-1:0][     DATA_W-1:0] wdata;
  logic [   NUM_REQ-1:0]                                  gnt;
  logic [   NUM_REQ-1:0]                                  rvalid_q;
  logic [DTCM_BANKS-1:0][    DATA_W-1:0]                  bank_rdata;
  logic [   NUM_REQ-1:0][DTCM_BANKS-1:0][DTCM_HALVES-1:0] rerr;

  assign req[REQ_LS0]       = ls0.req;
  assign bank_sel[REQ_LS0]  = ls0.bank_sel;
  assign row[REQ_LS0]       = ls0.row;
  assign rd[REQ_LS0]        = ls0.rd;
  assign be[REQ_LS0]        = ls0.be;
  assign wdata[REQ_LS0]     = ls0.wdata;
  assign ls0.gnt            = gnt[REQ_LS0];
  assign ls0.rvalid         = rvalid_q[REQ_LS0];
  assign ls0.rdata          = bank_rdata;
  assign ls0.rerr = rerr[REQ_LS0];

  assign req[REQ_LS1]       = ls1.req;
  assign bank_sel[REQ_LS1]  = ls1.bank_sel;
  assign row[REQ_LS1]       = ls1.row;
  assign rd[REQ_LS1]        = ls1.rd;
  assign be[REQ_LS1]        = ls1.be;
  assign wdata[REQ_LS1]     = ls1.wdata;
  assign ls1.gnt            = gnt[REQ_LS1];
  assign ls1.rvalid         = rvalid_q[REQ_LS1];
  assign ls1.rdata          = bank_rdata;
  assign ls1.rerr = rerr[REQ_LS1];

  assign req[REQ_DMA]       = dma.req;
  assign bank_sel[REQ_DMA]  = dma.bank_sel;
  assign row[REQ_DMA]       = dma.row;
  assign rd[REQ_DMA]        = dma.rd;
  assign be[REQ_DMA]        = dma.be;
  assign wdata[REQ_DMA]     = dma.wdata;
  assign dma.gnt            = gnt[REQ_DMA];
  assign dma.rvalid         = rvalid_q[REQ_DMA];
  assign dma.rdata          = bank_rdata;
  assign dma.rerr = rerr[REQ_DMA];

  assign req[REQ_HOST]      = host.req;
  assign bank_sel[REQ_HOST] = host.bank_sel;
  assign row[REQ_HOST]      = host.row;
  assign rd[REQ_HOST]       = host.rd;
  assign be[REQ_HOST]       = host.be;
  assign wdata[REQ_HOST]    = host.wdata;
  assign host.gnt           = gnt[REQ_HOST];
  assign host.rvalid        = rvalid_q[REQ_HOST];
  assign host.rdata         = bank_rdata;
  assign host.rerr = rerr[REQ_HOST];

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
  logic [NUM_REQ-1:0][DTCM_BANKS-1:0] read_bank;
  logic [NUM_REQ-1:0][DTCM_BANKS-1:0] write_bank;
  logic [NUM_REQ-1:0]                 write_gnt;

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      for (int b = 0; b < DTCM_BANKS; b++) begin
        read_bank[r][b]  = |rd[r][b];
        write_bank[r][b] = |be[r][b];
      end
      write_gnt[r] = gnt[r] && |(bank_sel[r] & write_bank[r]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rvalid_q <= '0;
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        rvalid_q[r] <= gnt[r] && |(bank_sel[r] & read_bank[r]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Crossbar
  // --------------------------------------------------------------------------
  logic [DTCM_BANKS-1:0][    NUM_REQ-1:0] owner;
  logic [DTCM_BANKS-1:0]                  bank_access;
  logic [DTCM_BANKS-1:0][      ROW_W-1:0] bank_row;
  logic [DTCM_BANKS-1:0][DTCM_HALVES-1:0] bank_rd;
  logic [DTCM_BANKS-1:0][       BE_W-1:0] bank_be;
  logic [DTCM_BANKS-1:0][     DATA_W-1:0] bank_wdata;

  always_comb begin
    for (int b = 0; b < DTCM_BANKS; b++) begin
      bank_row[b]   = '0;
      bank_rd[b]    = '0;
      bank_be[b]    = '0;
      bank_wdata[b] = '0;
      for (int r = 0; r < NUM_REQ; r++) begin
        owner[b][r] = gnt[r] && bank_sel[r][b];
        bank_row[b] |= owner[b][r] ? row[r][b] : '0;
        bank_rd[b] |= owner[b][r] ? rd[r][b] : '0;
        bank_be[b] |= owner[b][r] ? be[r][b] : '0;
        bank_wdata[b] |= owner[b][r] ? wdata[r][b] : '0;
      end
      bank_access[b] = |owner[b];
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  // A write-back goes only into a bank that no requester presents, which
  // follows from the requesters' registered requests and not from the grant.
  ecc_cfg_t                                                     ecc_cfg;
  logic      [DTCM_BANKS-1:0]                                   bank_idle;
  logic      [DTCM_BANKS-1:0][    NUM_REQ-1:0][DTCM_HALVES-1:0] presented_write;
  logic      [DTCM_BANKS-1:0][    NUM_REQ-1:0][      ROW_W-1:0] presented_row;
  logic      [DTCM_BANKS-1:0]                                   bank_inject;
  ecc_half_t [DTCM_BANKS-1:0][DTCM_HALVES-1:0]                  bank_status;
  logic      [DTCM_BANKS-1:0][      ROW_W-1:0]                  bank_status_row;
  logic      [DTCM_BANKS-1:0][    NUM_REQ-1:0]                  owner_q;

  always_comb begin
    for (int b = 0; b < DTCM_BANKS; b++) begin
      bank_idle[b] = 1'b1;
      for (int r = 0; r < NUM_REQ; r++) begin
        bank_idle[b] &= !(req[r] && bank_sel[r][b]);
        presented_write[b][r] = (req[r] && bank_sel[r][b]) ? halves_of(be[r][b]) : '0;
        presented_row[b][r]   = row[r][b];
      end
      bank_inject[b] = ecc_cfg.inject && owner[b][ecc_cfg.inject_req];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      owner_q <= '0;
    end else begin
      owner_q <= owner;
    end
  end

  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_bank
    cas_dtcm_bank #(
        .ROW_W(ROW_W)
    ) u_bank (
        .clk            (clk),
        .rst            (rst),
        .access         (bank_access[b]),
        .row            (bank_row[b]),
        .rd             (bank_rd[b]),
        .be             (bank_be[b]),
        .wdata          (bank_wdata[b]),
        .check          (ecc_cfg.check),
        .inject         (bank_inject[b]),
        .inject_mask    (ecc_cfg.inject_mask),
        .idle           (bank_idle[b]),
        .presented_write(presented_write[b]),
        .presented_row  (presented_row[b]),
        .busy           (bank_busy[b]),
        .rdata          (bank_rdata[b]),
        .status         (bank_status[b]),
        .status_row     (bank_status_row[b])
    );
  end

  // --------------------------------------------------------------------------
  // Uncorrectable halves of each requester
  // --------------------------------------------------------------------------
  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      for (int b = 0; b < DTCM_BANKS; b++) begin
        for (int h = 0; h < DTCM_HALVES; h++) begin
          rerr[r][b][h] = owner_q[b][r] && bank_status[b][h].uncorrectable;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Error registers and log
  // --------------------------------------------------------------------------
  cas_dtcm_ecc #(
      .ROW_W(ROW_W)
  ) u_ecc (
      .clk          (clk),
      .rst          (rst),
      .ecc_rb       (ecc_rb),
      .lock         (mpu_lock),
      .status       (bank_status),
      .status_row   (bank_status_row),
      .status_owner (owner_q),
      .write_gnt    (write_gnt),
      .cfg          (ecc_cfg),
      .corrected    (ecc_corrected),
      .uncorrectable(ecc_uncorrectable),
      .pending      (ecc_pending)
  );

endmodule

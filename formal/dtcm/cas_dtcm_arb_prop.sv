// ============================================================================
// cas_dtcm_arb_prop.sv : wait bound proof harness for the DTCM arbiter
// ============================================================================
module cas_dtcm_arb_prop
  import cas_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst,
    input logic                                      ls_rst,
    input logic     [   NUM_REQ-1:0]                 req,
    input logic     [   NUM_REQ-1:0][DTCM_BANKS-1:0] bank_sel,
    input logic     [DTCM_BANKS-1:0]                 bank_busy,
    input arb_cfg_t                                  cfg
);

  localparam int BOUND_MIN = 7;
  localparam int WAIT_W = 8;

  // --------------------------------------------------------------------------
  // Arbiter
  // --------------------------------------------------------------------------
  logic [NUM_REQ-1:0]             gnt;
  logic [NUM_REQ-1:0]             urgent;
  logic [NUM_REQ-1:0][WAIT_W-1:0] wait_cycles;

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
  // Environment
  // --------------------------------------------------------------------------
  // The proof starts in reset. Settings hold after it, a request holds until
  // its grant, and a bank can only be busy in the cycle after its own grant.
  // The core reset, free here, may end a waiting load-store request in the
  // cycle it is high or in the next.
  logic                                      first_q = 1'b1;
  logic                                      ls_rst_q;
  logic     [   NUM_REQ-1:0]                 req_q;
  logic     [   NUM_REQ-1:0]                 gnt_q;
  logic     [   NUM_REQ-1:0][DTCM_BANKS-1:0] bank_sel_q;
  arb_cfg_t                                  cfg_q;
  logic     [DTCM_BANKS-1:0]                 granted_q;

  always_ff @(posedge clk) begin
    first_q    <= 1'b0;
    ls_rst_q   <= ls_rst;
    req_q      <= req;
    gnt_q      <= gnt;
    bank_sel_q <= bank_sel;
    cfg_q      <= cfg;
  end

  always_comb begin
    granted_q = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (gnt_q[r]) granted_q |= bank_sel_q[r];
    end
  end

  always_comb begin
    if (first_q) begin
      assume (rst);
      assume (bank_busy == '0);
    end else begin
      assume (!rst);
      assume (cfg == cfg_q);
      assume ((bank_busy & ~granted_q) == '0);
      for (int r = 0; r < NUM_REQ; r++) begin
        if (req_q[r] && !gnt_q[r]) begin
          assume ((req[r] && bank_sel[r] == bank_sel_q[r]) ||
                  (r <= REQ_LS1 && !req[r] && (ls_rst || ls_rst_q)));
        end
      end
    end
    for (int r = 0; r < NUM_REQ; r++) begin
      if (req[r]) assume (bank_sel[r] != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Wait bound
  // --------------------------------------------------------------------------
  logic [NUM_REQ-1:0][7:0] bound_eff;

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      bound_eff[r] = (cfg.bound[r] < ARB_BOUND_W'(BOUND_MIN)) ? 8'(BOUND_MIN) : 8'(cfg.bound[r]);
    end
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    a_wait_bound :
    assert property (@(posedge clk) rst || !req[r] || wait_cycles[r] <= bound_eff[r]);
  end

  // --------------------------------------------------------------------------
  // Gather and scatter cases
  // --------------------------------------------------------------------------
  // The assumptions leave the bank mask free and let every bank granted in a
  // cycle be busy in the next, so a request of all eight banks and the
  // read-modify-write holds of a scatter are inside them. These covers show
  // that the proof meets both.
  for (genvar r = REQ_LS0; r <= REQ_LS1; r++) begin : g_ls
    c_scatter_held :
    cover property (@(posedge clk) !rst && gnt_q[r] && bank_sel_q[r] == '1 && bank_busy == '1);

    c_eight_banks_wait :
    cover property (@(posedge clk) !rst && req[r] && bank_sel[r] == '1 && gnt[r] &&
                                   wait_cycles[r] >= 8'(BOUND_MIN + 1));

    c_behind_scatter :
    cover property (@(posedge clk) !rst && req[r] && bank_sel[r] == '1 && gnt[r] &&
                                   $past(bank_busy) == '1);

    // A waiting request that the core reset ends
    c_request_dropped :
    cover property (@(posedge clk) !rst && req_q[r] && !gnt_q[r] && !req[r]);
  end

endmodule

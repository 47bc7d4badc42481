// ============================================================================
// cas_dtcm_arb.sv : DTCM bank arbiter with urgency and weights
// ============================================================================
module cas_dtcm_arb
  import cas_pkg::*;
#(
    parameter int WAIT_W = 8
) (
    input  logic                                      clk,
    input  logic                                      rst,
    input  logic     [   NUM_REQ-1:0]                 req,
    input  logic     [   NUM_REQ-1:0][DTCM_BANKS-1:0] bank_sel,
    input  logic     [DTCM_BANKS-1:0]                 bank_busy,
    input  arb_cfg_t                                  cfg,
    output logic     [   NUM_REQ-1:0]                 gnt,
    output logic     [   NUM_REQ-1:0]                 urgent,
    output logic     [   NUM_REQ-1:0][    WAIT_W-1:0] wait_cycles
);

  // --------------------------------------------------------------------------
  // Limits
  // --------------------------------------------------------------------------
  // A requester turns urgent URGENT_LEAD cycles before its bound. Three older
  // urgent requesters on one bank, each held up once by a read-modify-write,
  // take six cycles, so a bound below URGENT_LEAD + 1 is raised to it.
  localparam int URGENT_LEAD = 6;
  localparam int BOUND_MIN = (ARB_BOUND_MIN > URGENT_LEAD) ? ARB_BOUND_MIN : URGENT_LEAD + 1;
  localparam int AGE_W = 4;
  localparam int PTR_W = $clog2(NUM_REQ);

  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // --------------------------------------------------------------------------
  // Effective settings
  // --------------------------------------------------------------------------
  logic [NUM_REQ-1:0][ ARB_BOUND_W-1:0] bound_eff;
  logic [NUM_REQ-1:0][ ARB_BOUND_W-1:0] threshold;
  logic [NUM_REQ-1:0][ARB_WEIGHT_W-1:0] weight_eff;

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      bound_eff[r]  = (cfg.bound[r] < ARB_BOUND_W'(BOUND_MIN)) ? ARB_BOUND_W'(BOUND_MIN) :
          cfg.bound[r];
      threshold[r] = bound_eff[r] - ARB_BOUND_W'(URGENT_LEAD);
      weight_eff[r] = (cfg.weight[r] == '0) ? ARB_WEIGHT_W'(1) : cfg.weight[r];
    end
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  logic [NUM_REQ-1:0][      WAIT_W-1:0] wait_q;
  logic [NUM_REQ-1:0][       AGE_W-1:0] age_q;
  logic [NUM_REQ-1:0][ARB_WEIGHT_W-1:0] credit_q;
  logic [  PTR_W-1:0]                   ptr_q;

  // --------------------------------------------------------------------------
  // Urgency and round credits
  // --------------------------------------------------------------------------
  logic                                 round_done;
  logic [NUM_REQ-1:0][ARB_WEIGHT_W-1:0] credit_eff;
  logic [NUM_REQ-1:0]                   eligible;
  logic [NUM_REQ-1:0][       PTR_W-1:0] rank;

  always_comb begin
    round_done = 1'b1;
    for (int r = 0; r < NUM_REQ; r++) begin
      urgent[r] = !rst && req[r] && (wait_q[r] >= WAIT_W'(threshold[r]));
      if (req[r] && credit_q[r] != '0) begin
        round_done = 1'b0;
      end
    end

    for (int r = 0; r < NUM_REQ; r++) begin
      // Credit left from a larger weight is cut to the present weight
      if (round_done || credit_q[r] > weight_eff[r]) begin
        credit_eff[r] = weight_eff[r];
      end else begin
        credit_eff[r] = credit_q[r];
      end
      eligible[r]   = credit_eff[r] != '0;
      rank[r]       = PTR_W'(r) - ptr_q;
    end
  end

  // --------------------------------------------------------------------------
  // Pairwise order
  // --------------------------------------------------------------------------
  logic [NUM_REQ-1:0][NUM_REQ-1:0] ahead;
  logic [NUM_REQ-1:0][NUM_REQ-1:0] overlap;

  always_comb begin
    for (int i = 0; i < NUM_REQ; i++) begin
      for (int j = 0; j < NUM_REQ; j++) begin
        overlap[i][j] = req[i] && (|(bank_sel[i] & bank_sel[j]));
        if (i == j) begin
          ahead[i][j] = 1'b0;
        end else if (urgent[i] != urgent[j]) begin
          ahead[i][j] = urgent[i];
        end else if (urgent[i]) begin
          ahead[i][j] = (age_q[i] > age_q[j]) || (age_q[i] == age_q[j] && i < j);
        end else if (eligible[i] != eligible[j]) begin
          ahead[i][j] = eligible[i];
        end else begin
          ahead[i][j] = rank[i] < rank[j];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  // Each pass settles one more place of the order, so NUM_REQ passes resolve
  // every grant. An urgent requester holds its banks whether or not it wins.
  logic [NUM_REQ-1:0] bank_free;
  logic [NUM_REQ-1:0] take;
  logic [NUM_REQ-1:0] take_next;

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      bank_free[r] = !(|(bank_sel[r] & bank_busy));
    end

    take = '0;
    for (int pass = 0; pass < NUM_REQ; pass++) begin
      for (int j = 0; j < NUM_REQ; j++) begin
        take_next[j] = req[j] && bank_free[j];
        for (int i = 0; i < NUM_REQ; i++) begin
          if (ahead[i][j] && overlap[i][j] && (urgent[i] || take[i])) begin
            take_next[j] = 1'b0;
          end
        end
      end
      take = take_next;
    end

    gnt = rst ? '0 : take;
  end

  // --------------------------------------------------------------------------
  // Pointer advance
  // --------------------------------------------------------------------------
  logic [NUM_REQ-1:0] lead;
  logic               advance;
  logic [  PTR_W-1:0] ptr_d;

  always_comb begin
    advance = 1'b0;
    ptr_d   = ptr_q;
    for (int j = 0; j < NUM_REQ; j++) begin
      lead[j] = gnt[j] && !urgent[j];
      for (int i = 0; i < NUM_REQ; i++) begin
        if (ahead[i][j] && gnt[i] && !urgent[i]) begin
          lead[j] = 1'b0;
        end
      end
      if (lead[j] && credit_eff[j] == ARB_WEIGHT_W'(1)) begin
        advance = 1'b1;
        ptr_d   = PTR_W'(j) + PTR_W'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      wait_q   <= '0;
      age_q    <= '0;
      credit_q <= '0;
      ptr_q    <= '0;
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        if (req[r] && !gnt[r]) begin
          wait_q[r] <= (wait_q[r] == WAIT_MAX) ? WAIT_MAX : wait_q[r] + WAIT_W'(1);
        end else begin
          wait_q[r] <= '0;
        end

        if (urgent[r] && !gnt[r]) begin
          age_q[r] <= (age_q[r] == AGE_MAX) ? AGE_MAX : age_q[r] + AGE_W'(1);
        end else begin
          age_q[r] <= '0;
        end

        if (gnt[r] && credit_eff[r] != '0) begin
          credit_q[r] <= credit_eff[r] - ARB_WEIGHT_W'(1);
        end else begin
          credit_q[r] <= credit_eff[r];
        end
      end

      if (advance) begin
        ptr_q <= ptr_d;
      end
    end
  end

  assign wait_cycles = wait_q;

endmodule

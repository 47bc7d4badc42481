// ============================================================================
// cas_dma_wrr.sv : weighted round-robin pick among the channels
// ============================================================================
module cas_dma_wrr
  import cas_dma_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst,
    input  logic [CHANNELS-1:0]               req,
    input  logic [CHANNELS-1:0][WEIGHT_W-1:0] weight,
    input  logic                              take,
    output logic [CHANNELS-1:0]               pick,
    output logic [    CH_W-1:0]               pick_chan
);

  logic [CHANNELS-1:0][WEIGHT_W-1:0] credit_q;
  logic [CHANNELS-1:0][WEIGHT_W-1:0] credit_eff;
  logic [    CH_W-1:0]               ptr_q;
  logic                              round_done;
  logic [CHANNELS-1:0]               eligible;

  // --------------------------------------------------------------------------
  // Round credits
  // --------------------------------------------------------------------------
  // A round ends when no requesting channel has credit left, so an idle
  // channel never holds the others back. Credit left from a larger weight is
  // cut to the present weight, so a new weight counts from the next pick. A
  // weight is never 0, so the cut leaves round_done and eligible as they are.
  always_comb begin
    round_done = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      if (req[c] && credit_q[c] != '0) begin
        round_done = 1'b0;
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (round_done || credit_q[c] > weight[c]) begin
        credit_eff[c] = weight[c];
      end else begin
        credit_eff[c] = credit_q[c];
      end
      eligible[c] = req[c] && credit_eff[c] != '0;
    end
  end

  // --------------------------------------------------------------------------
  // Rotating priority from the pointer
  // --------------------------------------------------------------------------
  always_comb begin
    logic [CH_W-1:0] index;
    logic            found;
    pick      = '0;
    pick_chan = '0;
    found     = 1'b0;
    for (int step = 0; step < CHANNELS; step++) begin
      index = ptr_q + CH_W'(step);
      if (!found && eligible[index]) begin
        found       = 1'b1;
        pick[index] = 1'b1;
        pick_chan   = index;
      end
    end
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      credit_q <= '0;
      ptr_q    <= '0;
    end else if (take && |pick) begin
      credit_q <= credit_eff;
      credit_q[pick_chan] <= credit_eff[pick_chan] - WEIGHT_W'(1);
      if (credit_eff[pick_chan] == WEIGHT_W'(1)) begin
        ptr_q <= pick_chan + CH_W'(1);
      end else begin
        ptr_q <= pick_chan;
      end
    end
  end

endmodule

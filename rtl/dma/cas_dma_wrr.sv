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
  // channel never holds the others back.
  always_comb begin
    round_done = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      if (req[c] && credit_q[c] != '0) begin
        round_done = 1'b0;
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      credit_eff[c] = round_done ? weight[c] : credit_q[c];
      eligible[c]   = req[c] && credit_eff[c] != '0;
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

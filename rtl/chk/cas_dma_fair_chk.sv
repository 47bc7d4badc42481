// ============================================================================
// cas_dma_fair_chk.sv : weighted fair pick assertions
// ============================================================================
module cas_dma_fair_chk
  import cas_dma_pkg::*;
#(
    parameter int TIME_W = 16
) (
    input logic                             clk,
    input logic                             rst_in,
    input logic [CHANNELS-1:0]              req,
    input logic [CHANNELS-1:0]              first,
    input logic [CHANNELS-1:0]              pick,
    input logic [    CH_W-1:0]              pick_chan,
    input logic [CHANNELS-1:0][TIME_W-1:0]  time_q
);

  // --------------------------------------------------------------------------
  // Reset gate
  // --------------------------------------------------------------------------
  logic rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (),
      .rst   (rst)
  );

  localparam logic [TIME_W-1:0] HALF = TIME_W'(1) << (TIME_W - 1);

  // --------------------------------------------------------------------------
  // The pick
  // --------------------------------------------------------------------------
  logic              behind;
  logic [TIME_W-1:0] spread;

  always_comb begin
    logic [TIME_W-1:0] low;
    logic [TIME_W-1:0] high;
    behind = 1'b0;
    low    = time_q[0];
    high   = time_q[0];
    for (int c = 0; c < CHANNELS; c++) begin
      if (req[c] && first[c] && !first[pick_chan]) behind = 1'b1;
      if (req[c] && first[c] == first[pick_chan] && time_q[c] < time_q[pick_chan]) behind = 1'b1;
      if (time_q[c] < low) low = time_q[c];
      if (time_q[c] > high) high = time_q[c];
    end
    spread = high - low;
  end

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(pick) && (pick & ~req) == '0)
  else $error("pick %b for requests %b", pick, req);

  // Work-conserving: a request is never left without a pick
  a_pick_any :
  assert property (@(posedge clk) disable iff (rst) |req |-> pick[pick_chan])
  else $error("requests %b, but no pick", req);

  a_pick_least :
  assert property (@(posedge clk) disable iff (rst) |pick |-> !behind)
  else $error("channel %0d picked ahead of a requesting channel that goes first or is further behind",
              pick_chan);

  // The times never wrap, so their order is the order of the shares
  a_times_close :
  assert property (@(posedge clk) disable iff (rst) spread < HALF)
  else $error("virtual times %0d apart", spread);

endmodule

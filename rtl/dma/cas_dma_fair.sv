// ============================================================================
// cas_dma_fair.sv : weighted fair pick of system bursts
// ============================================================================
module cas_dma_fair
  import cas_dma_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst,
    input  logic [CHANNELS-1:0]               req,
    input  logic [CHANNELS-1:0]               active,
    input  logic [CHANNELS-1:0][WEIGHT_W-1:0] weight,
    input  logic                              take,
    output logic [CHANNELS-1:0]               pick,
    output logic [    CH_W-1:0]               pick_chan
);

  // Each pick moves the channel's virtual time on by 720 / weight, so the
  // channel with the least virtual time is the one furthest behind its
  // share. A channel that is briefly not ready keeps its lead, because a
  // write channel refilling its staging blocks must not lose its turns.
  localparam int TIME_W = 16;
  localparam int STEP_W = 10;
  localparam logic [TIME_W-1:0] LAG_MAX = TIME_W'(8 * 720);
  localparam logic [TIME_W-1:0] HALF = TIME_W'(1) << (TIME_W - 1);

  // --------------------------------------------------------------------------
  // Steps, 720 / weight rounded
  // --------------------------------------------------------------------------
  function automatic logic [STEP_W-1:0] step_of(logic [WEIGHT_W-1:0] w);
    case (w)
      4'd1:    return STEP_W'(720);
      4'd2:    return STEP_W'(360);
      4'd3:    return STEP_W'(240);
      4'd4:    return STEP_W'(180);
      4'd5:    return STEP_W'(144);
      4'd6:    return STEP_W'(120);
      4'd7:    return STEP_W'(103);
      4'd8:    return STEP_W'(90);
      4'd9:    return STEP_W'(80);
      4'd10:   return STEP_W'(72);
      4'd11:   return STEP_W'(65);
      4'd12:   return STEP_W'(60);
      4'd13:   return STEP_W'(55);
      4'd14:   return STEP_W'(51);
      4'd15:   return STEP_W'(48);
      default: return STEP_W'(720);
    endcase
  endfunction

  logic [CHANNELS-1:0][TIME_W-1:0] time_q;

  // --------------------------------------------------------------------------
  // Least virtual time among the ready channels
  // --------------------------------------------------------------------------
  always_comb begin
    logic [TIME_W-1:0] best;
    logic              found;
    pick      = '0;
    pick_chan = '0;
    best      = '0;
    found     = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (req[c] && (!found || time_q[c] < best)) begin
        found     = 1'b1;
        best      = time_q[c];
        pick_chan = CH_W'(c);
      end
    end
    if (found) begin
      pick[pick_chan] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Lead of the active channels
  // --------------------------------------------------------------------------
  logic [TIME_W-1:0] lead;
  logic              any_active;
  logic              all_high;

  always_comb begin
    lead       = '0;
    any_active = 1'b0;
    all_high   = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      if (active[c] && time_q[c] > lead) begin
        lead = time_q[c];
      end
      any_active = any_active || active[c];
      all_high   = all_high && time_q[c][TIME_W-1];
    end
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // A channel far behind, idle ones included, is brought to a fixed lag
  // behind the lead, so one returning from idle gets a bounded run of turns. When
  // every time has its top bit set, the bit is dropped from all of them.
  always_ff @(posedge clk) begin
    if (rst) begin
      time_q <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        logic [TIME_W-1:0] next;
        next = time_q[c];
        if (take && pick[c]) begin
          next = next + TIME_W'(step_of(weight[c]));
        end
        if (any_active && lead >= LAG_MAX && next < lead - LAG_MAX) begin
          next = lead - LAG_MAX;
        end
        if (all_high) begin
          next = next & ~HALF;
        end
        time_q[c] <= next;
      end
    end
  end

endmodule

// ============================================================================
// cas_dma_fair.sv : weighted fair pick among the channels
// ============================================================================
module cas_dma_fair
  import cas_dma_pkg::*;
#(
    // Weight-1 turns that a busy channel may fall behind the lead and keep
    parameter int BUSY_TURNS = 8,
    // Weight-1 turns that an idle channel is kept behind the lead
    parameter int IDLE_TURNS = 8,
    parameter int TIME_W     = 16
) (
    input  logic                              clk,
    input  logic                              rst,
    input  logic [CHANNELS-1:0]               req,
    // Channels that go before the others, in the order of their times
    input  logic [CHANNELS-1:0]               first,
    // Busy channels, which keep the turns they miss
    input  logic [CHANNELS-1:0]               active,
    input  logic [CHANNELS-1:0][WEIGHT_W-1:0] weight,
    input  logic                              take,
    output logic [CHANNELS-1:0]               pick,
    output logic [    CH_W-1:0]               pick_chan
);

  // Each pick moves the channel's virtual time on by 720 / weight, so the
  // channel with the least virtual time is the one furthest behind its
  // share. A busy channel that briefly has nothing to offer keeps its lag and
  // takes its turns when it has work again, up to BUSY_TURNS turns of weight
  // 1 behind the lead. An idle channel is kept IDLE_TURNS behind, so one
  // that starts gets a bounded run of turns.
  localparam int STEP_W = 10;
  localparam int TURN = 720;
  localparam logic [TIME_W-1:0] LAG_BUSY = TIME_W'(BUSY_TURNS * TURN);
  localparam logic [TIME_W-1:0] LAG_IDLE = TIME_W'(IDLE_TURNS * TURN);
  localparam logic [TIME_W-1:0] HALF = TIME_W'(1) << (TIME_W - 1);

  // A busy channel stays within LAG_BUSY and a step of the lead, and an idle
  // one within LAG_IDLE of it or below a lead that went idle, so all times
  // stay less than half the range apart, and the top bit can be dropped from
  // all of them once all have it.
  if (IDLE_TURNS > BUSY_TURNS || (BUSY_TURNS + IDLE_TURNS + 2) * TURN >= 2 ** (TIME_W - 1))
  begin : g_bad_lag
    $error("cas_dma_fair: the lags do not fit TIME_W");
  end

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
  // Order of the times, ties to the lower channel
  // --------------------------------------------------------------------------
  // ahead[c][d] is 1 when channel c comes before channel d. One compare of
  // each pair runs from registers only, beside the requests.
  logic [CHANNELS-1:0][CHANNELS-1:0] ahead;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      ahead[c][c] = 1'b1;
      for (int d = c + 1; d < CHANNELS; d++) begin
        ahead[c][d] = time_q[c] <= time_q[d];
        ahead[d][c] = !ahead[c][d];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Least virtual time among the requesting channels
  // --------------------------------------------------------------------------
  logic [CHANNELS-1:0][CHANNELS-1:0] prior;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      for (int d = 0; d < CHANNELS; d++) begin
        prior[c][d] = first[c] == first[d] ? ahead[c][d] : first[c];
      end
    end
  end

  always_comb begin
    pick_chan = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      pick[c] = req[c];
      for (int d = 0; d < CHANNELS; d++) begin
        if (d != c && req[d] && !prior[c][d]) begin
          pick[c] = 1'b0;
        end
      end
      if (pick[c]) begin
        pick_chan = CH_W'(c);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lead of the busy channels
  // --------------------------------------------------------------------------
  logic [TIME_W-1:0] lead;
  logic              any_active;
  logic              all_high;

  always_comb begin
    lead       = '0;
    any_active = |active;
    all_high   = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      logic last;
      last = active[c];
      for (int d = 0; d < CHANNELS; d++) begin
        if (d != c && active[d] && ahead[c][d]) begin
          last = 1'b0;
        end
      end
      if (last) begin
        lead = time_q[c];
      end
      all_high = all_high && time_q[c][TIME_W-1];
    end
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // A channel further behind the lead than its lag is brought up to it. When
  // every time has its top bit set, the bit is dropped from all of them. Both
  // next values of each time, with and without a pick, are formed from
  // registers alone, so the take, which can come late in the cycle, only
  // selects between them.
  function automatic logic [TIME_W-1:0] settle(logic [TIME_W-1:0] value, logic raise,
                                               logic [TIME_W-1:0] floor, logic drop);
    logic [TIME_W-1:0] next;
    next = (raise && value < floor) ? floor : value;
    return drop ? next & ~HALF : next;
  endfunction

  logic [CHANNELS-1:0][TIME_W-1:0] kept;
  logic [CHANNELS-1:0][TIME_W-1:0] stepped;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      logic [TIME_W-1:0] lag;
      logic              raise;
      lag        = active[c] ? LAG_BUSY : LAG_IDLE;
      raise      = any_active && lead >= lag;
      kept[c]    = settle(time_q[c], raise, lead - lag, all_high);
      stepped[c] = settle(time_q[c] + TIME_W'(step_of(weight[c])), raise, lead - lag, all_high);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      time_q <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        time_q[c] <= (take && pick[c]) ? stepped[c] : kept[c];
      end
    end
  end

endmodule

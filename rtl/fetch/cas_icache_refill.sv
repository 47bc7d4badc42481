// ============================================================================
// cas_icache_refill.sv : instruction cache refill slots and bus side
// ============================================================================
module cas_icache_refill
  import cas_pkg::*;
  import cas_fetch_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst,
    input  logic                                                core_rst,
    input  logic               [IC_HALVES-1:0]                  start,
    input  logic               [IC_HALVES-1:0][LINE_ADDR_W-1:0] start_line,
    input  logic                                                start_priv,
    input  logic               [IC_HALVES-1:0]                  drop,
    input  logic                                                mpu_changed,
    output logic               [IC_HALVES-1:0]                  busy,
    output logic               [IC_HALVES-1:0]                  full,
    output logic               [IC_HALVES-1:0]                  dropped,
    output logic               [IC_HALVES-1:0]                  error,
    output logic               [IC_HALVES-1:0][LINE_ADDR_W-1:0] line,
    output logic               [IC_HALVES-1:0][ITCM_LINE_W-1:0] buffer,
           cas_refill_if.cache                                  bus
);

  localparam int BEAT_BITS = 64;
  localparam int BEATS = ITCM_LINE_W / BEAT_BITS;
  localparam int BEAT_W = $clog2(BEATS);

  typedef enum logic [2:0] {
    SLOT_IDLE  = 3'd0,
    SLOT_CHECK = 3'd1,
    SLOT_REQ   = 3'd2,
    SLOT_DATA  = 3'd3,
    SLOT_FULL  = 3'd4
  } slot_state_e;

  slot_state_e [IC_HALVES-1:0]             state_q;
  logic        [IC_HALVES-1:0]             priv_q;
  logic        [IC_HALVES-1:0]             dropped_q;
  logic        [IC_HALVES-1:0]             error_q;
  logic        [IC_HALVES-1:0][BEAT_W-1:0] beat_q;

  // --------------------------------------------------------------------------
  // Request channel
  // --------------------------------------------------------------------------
  // A request on the bus stays there until it is taken, so the slot shown in
  // the last cycle keeps the port while it waits.
  logic        [IC_HALVES-1:0]             want;
  logic                                    shown_q;
  logic                                    shown_slot_q;
  logic                                    ar_slot;
  logic                                    accept;

  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      want[h] = state_q[h] == SLOT_REQ;
    end
  end

  assign ar_slot      = shown_q ? shown_slot_q : !want[0];
  assign bus.ar_valid = want[ar_slot];
  assign bus.ar_addr  = {line[ar_slot], 5'b0};
  assign bus.ar_priv  = priv_q[ar_slot];
  assign accept       = bus.ar_valid && bus.ar_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      shown_q      <= 1'b0;
      shown_slot_q <= 1'b0;
    end else begin
      shown_q      <= bus.ar_valid && !bus.ar_ready;
      shown_slot_q <= ar_slot;
    end
  end

  // --------------------------------------------------------------------------
  // Order of the reads on the bus
  // --------------------------------------------------------------------------
  // Both slots read with one ID, so the data returns in request order. A slot
  // has at most one read out, so two places hold every read.
  logic [1:0] order_q;
  logic [1:0] order_count_q;
  logic       beat_slot;
  logic       pop;

  assign beat_slot = order_q[0];
  assign pop       = bus.r_valid && bus.r_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      case ({
        accept, pop
      })
        2'b10: begin
          order_q[order_count_q[0]] <= ar_slot;
          order_count_q <= order_count_q + 2'd1;
        end
        2'b01: begin
          order_q[0]    <= order_q[1];
          order_count_q <= order_count_q - 2'd1;
        end
        2'b11: begin
          if (order_count_q == 2'd1) begin
            order_q[0] <= ar_slot;
          end else begin
            order_q[0] <= order_q[1];
            order_q[1] <= ar_slot;
          end
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  // A core reset drops a slot whose request is not yet on the bus, and lets
  // one with a read out finish with its line discarded, because the order of
  // the reads on the bus outlives the core reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      state_q   <= '{default: SLOT_IDLE};
      priv_q    <= '0;
      dropped_q <= '0;
      error_q   <= '0;
      beat_q    <= '0;
    end else begin
      for (int h = 0; h < IC_HALVES; h++) begin
        logic beat;
        beat = bus.r_valid && beat_slot == 1'(h);
        case (state_q[h])
          SLOT_IDLE, SLOT_FULL: begin
            // A good line is installed in its one full cycle. A failed line is
            // never installed, so it stays in the slot for the lookups until
            // the slot starts another refill, or an invalidation or a core
            // reset drops it. Both lines of a window can then fail and still
            // be taken together.
            if (state_q[h] == SLOT_IDLE || !error_q[h] || drop[h] || core_rst) begin
              state_q[h] <= SLOT_IDLE;
            end
            if (start[h] && !core_rst) begin
              state_q[h]   <= SLOT_CHECK;
              priv_q[h]    <= start_priv;
              dropped_q[h] <= 1'b0;
              error_q[h]   <= 1'b0;
              beat_q[h]    <= '0;
            end
          end
          SLOT_CHECK: begin
            // A lookup made in the cycle an MPU write took effect used the old settings
            if (core_rst || mpu_changed) begin
              state_q[h] <= SLOT_IDLE;
            end else begin
              state_q[h] <= SLOT_REQ;
            end
          end
          SLOT_REQ: begin
            if (accept && ar_slot == 1'(h)) begin
              state_q[h] <= SLOT_DATA;
            end
          end
          SLOT_DATA: begin
            if (beat) begin
              beat_q[h] <= beat_q[h] + BEAT_W'(1);
              if (bus.r_err) begin
                error_q[h] <= 1'b1;
              end
              if (bus.r_last) begin
                state_q[h] <= SLOT_FULL;
              end
            end
          end
          default: state_q[h] <= SLOT_IDLE;
        endcase
        if ((drop[h] || core_rst) && state_q[h] != SLOT_IDLE) begin
          dropped_q[h] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Line buffers
  // --------------------------------------------------------------------------
  logic [IC_HALVES-1:0][LINE_ADDR_W-1:0] line_q;
  logic [IC_HALVES-1:0][ITCM_LINE_W-1:0] buffer_q;

  always_ff @(posedge clk) begin
    for (int h = 0; h < IC_HALVES; h++) begin
      if ((state_q[h] == SLOT_IDLE || state_q[h] == SLOT_FULL) && start[h]) begin
        line_q[h] <= start_line[h];
      end
      if (state_q[h] == SLOT_DATA && bus.r_valid && beat_slot == 1'(h)) begin
        buffer_q[h][beat_q[h]*BEAT_BITS+:BEAT_BITS] <= bus.r_data;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      busy[h] = state_q[h] != SLOT_IDLE;
      full[h] = state_q[h] == SLOT_FULL;
    end
  end

  assign dropped = dropped_q;
  assign error   = error_q;
  assign line    = line_q;
  assign buffer  = buffer_q;

  // Checked under the MPU settings of its lookup and not yet performed, which
  // a refill is at its last beat, so an MPU write waits for a refill on the bus
  always_comb begin
    bus.pending = 1'b0;
    for (int h = 0; h < IC_HALVES; h++) begin
      if (state_q[h] == SLOT_CHECK || state_q[h] == SLOT_REQ || state_q[h] == SLOT_DATA) begin
        bus.pending = 1'b1;
      end
    end
  end

endmodule

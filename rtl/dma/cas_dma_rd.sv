// ============================================================================
// cas_dma_rd.sv : system reads into the shared read pool
// ============================================================================
module cas_dma_rd
  import cas_pkg::*;
  import cas_dma_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst,
    input  dma_burst_t [  CHANNELS-1:0]               bursts,
    input  logic       [  CHANNELS-1:0]               dirs,
    input  logic       [  CHANNELS-1:0]               stop,
    input  logic       [  CHANNELS-1:0][WEIGHT_W-1:0] weight,
    input  logic       [  CHANNELS-1:0]               active,
    input  logic                                      hold,
    input  logic       [  CHANNELS-1:0]               select,
    output logic       [  CHANNELS-1:0]               offer,
    output logic       [  CHANNELS-1:0]               burst_take,
    // MPU lookup of a read burst
    output logic                                      lookup_req,
    input  logic                                      lookup_gnt,
    input  logic                                      allow,
    output logic       [    ADDR_W-1:0]               lookup_addr,
    output logic       [    ADDR_W-1:0]               lookup_last,
    output logic       [      CH_W-1:0]               lookup_chan,
    // Read request and data
    output logic                                      ar_valid,
    input  logic                                      ar_ready,
    output logic       [    ADDR_W-1:0]               ar_addr,
    output logic       [      CH_W-1:0]               ar_id,
    output logic       [    BEAT_W-1:0]               ar_len,
    input  logic                                      r_valid,
    input  logic       [      CH_W-1:0]               r_id,
    input  logic       [          63:0]               r_data,
    input  logic                                      r_last,
    input  logic                                      r_err,
    // Pool drain into the DTCM
    output dma_op_t    [  CHANNELS-1:0]               ops,
    input  logic       [  CHANNELS-1:0]               drain_take,
    input  logic                                      pool_re,
    input  logic       [BUF_ADDR_W-1:0]               pool_raddr,
    output logic       [          63:0]               pool_rdata,
    output dma_event_t [  CHANNELS-1:0]               events,
    output logic       [  CHANNELS-1:0]               quiet,
    output logic                                      waiting,
    output logic                                      pending
);

  localparam int PTR_W = BLOCK_W + 1;

  // --------------------------------------------------------------------------
  // Blocks and per-channel block order
  // --------------------------------------------------------------------------
  logic [POOL_BLOCKS-1:0]                               free_q;
  logic [POOL_BLOCKS-1:0][     ADDR_W-1:0]              blk_tcm_q;
  logic [POOL_BLOCKS-1:0][     ADDR_W-1:0]              blk_sys_q;
  logic [POOL_BLOCKS-1:0][     BEAT_W-1:0]              blk_len_q;
  logic [POOL_BLOCKS-1:0]                               blk_err_q;
  logic [   CHANNELS-1:0][POOL_BLOCKS-1:0][BLOCK_W-1:0] order_q;
  logic [   CHANNELS-1:0][      PTR_W-1:0]              issue_ptr_q;
  logic [   CHANNELS-1:0][      PTR_W-1:0]              recv_ptr_q;
  logic [   CHANNELS-1:0][      PTR_W-1:0]              drain_ptr_q;
  logic [   CHANNELS-1:0][     BEAT_W-1:0]              recv_beat_q;
  logic [   CHANNELS-1:0][     BEAT_W-1:0]              drain_beat_q;

  // Read request register
  logic                                                 ar_valid_q;
  logic                                                 ar_checked_q;
  logic                                                 ar_asked_q;
  logic [       CH_W-1:0]                               ar_chan_q;
  logic [     ADDR_W-1:0]                               ar_addr_q;
  logic [     BEAT_W-1:0]                               ar_len_q;
  logic [    BLOCK_W-1:0]                               ar_blk_q;

  // --------------------------------------------------------------------------
  // Burst pick and block allotment
  // --------------------------------------------------------------------------
  logic [   CHANNELS-1:0]                               want;
  logic [   CHANNELS-1:0]                               pick;
  logic [       CH_W-1:0]                               pick_chan;
  logic                                                 any_free;
  logic [    BLOCK_W-1:0]                               new_blk;
  logic                                                 load;

  // A channel holding its share of the pool or more (the blocks times its
  // weight over the weights of the busy channels that read, rounded up) takes
  // another block only while no busy reader under its share is without a
  // burst. Otherwise a slow channel would fill the pool while a faster one
  // waits between its descriptors, and hold it for as long as its own DTCM
  // turns take to drain it. The share is registered from registers. It is one
  // cycle old, but a load sets ar_valid_q, so no load follows one in the next
  // cycle.
  localparam int SUM_W = WEIGHT_W + CH_W;
  localparam int PROD_W = PTR_W + SUM_W;

  logic [   CHANNELS-1:0]                               reader;
  logic [   CHANNELS-1:0]                               under_q;
  logic [   CHANNELS-1:0]                               paused;
  logic [      SUM_W-1:0]                               read_weights;

  always_comb begin
    read_weights = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      reader[c] = active[c] && dirs[c] == DIR_TO_TCM;
      paused[c] = reader[c] && under_q[c] && !bursts[c].valid;
      if (reader[c]) begin
        read_weights = read_weights + SUM_W'(weight[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      under_q <= '1;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        under_q[c] <= PROD_W'(PTR_W'(issue_ptr_q[c] - drain_ptr_q[c])) * PROD_W'(read_weights) <
            PROD_W'(POOL_BLOCKS) * PROD_W'(weight[c]);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      offer[c] = bursts[c].valid && dirs[c] == DIR_TO_TCM && !stop[c] && |free_q &&
          (under_q[c] || paused == '0);
      want[c] = offer[c] && select[c];
    end
    any_free = |free_q;
    new_blk  = '0;
    for (int b = POOL_BLOCKS - 1; b >= 0; b--) begin
      if (free_q[b]) begin
        new_blk = BLOCK_W'(b);
      end
    end
  end

  cas_dma_fair u_fair (
      .clk      (clk),
      .rst      (rst),
      .req      (want),
      .first    ('0),
      .active   (active),
      .weight   (weight),
      .take     (load),
      .pick     (pick),
      .pick_chan(pick_chan)
  );

  assign load = |pick && !ar_valid_q && any_free && !hold;
  assign burst_take = load ? pick : '0;

  // --------------------------------------------------------------------------
  // Check, then request
  // --------------------------------------------------------------------------
  logic ar_drop;
  logic ar_deny;
  logic ar_pass;
  logic ar_done;

  // The MPU answers a lookup in the next cycle
  assign ar_drop = ar_valid_q && !ar_checked_q && stop[ar_chan_q];
  assign lookup_req = ar_valid_q && !ar_checked_q && !ar_asked_q;
  assign ar_deny = ar_asked_q && !stop[ar_chan_q] && !allow;
  assign ar_pass = ar_asked_q && !stop[ar_chan_q] && allow;
  assign lookup_addr = ar_addr_q;
  assign lookup_last = burst_last(ar_addr_q[ADDR_W-1:WORD_LSB], ar_len_q);
  assign lookup_chan = ar_chan_q;

  assign ar_valid = ar_valid_q && ar_checked_q;
  assign ar_addr = ar_addr_q;
  assign ar_id = ar_chan_q;
  assign ar_len = ar_len_q;
  assign ar_done = ar_valid && ar_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      ar_valid_q   <= 1'b0;
      ar_checked_q <= 1'b0;
      ar_asked_q   <= 1'b0;
      ar_chan_q    <= '0;
      ar_addr_q    <= '0;
      ar_len_q     <= '0;
      ar_blk_q     <= '0;
    end else if (load) begin
      ar_valid_q   <= 1'b1;
      ar_checked_q <= 1'b0;
      ar_asked_q   <= 1'b0;
      ar_chan_q    <= pick_chan;
      ar_addr_q    <= bursts[pick_chan].sys_addr;
      ar_len_q     <= bursts[pick_chan].len;
      ar_blk_q     <= new_blk;
    end else if (ar_drop || ar_deny || ar_done) begin
      ar_valid_q   <= 1'b0;
      ar_checked_q <= 1'b0;
      ar_asked_q   <= 1'b0;
    end else if (ar_pass) begin
      ar_checked_q <= 1'b1;
      ar_asked_q   <= 1'b0;
    end else if (lookup_req && lookup_gnt) begin
      ar_asked_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Read data, registered at the port
  // --------------------------------------------------------------------------
  logic               r_valid_q;
  logic [   CH_W-1:0] r_id_q;
  logic [       63:0] r_data_q;
  logic               r_last_q;
  logic               r_err_q;
  logic [BLOCK_W-1:0] r_blk;
  logic               r_bad;

  always_ff @(posedge clk) begin
    if (rst) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      r_id_q   <= r_id;
      r_data_q <= r_data;
      r_last_q <= r_last;
      r_err_q  <= r_err;
    end
  end

  assign r_blk = order_q[r_id_q][recv_ptr_q[r_id_q][BLOCK_W-1:0]];
  assign r_bad = r_err_q || blk_err_q[r_blk];

  // --------------------------------------------------------------------------
  // Pool
  // --------------------------------------------------------------------------
  cas_ram_1r1w #(
      .DEPTH(POOL_BLOCKS * BLOCK_BEATS),
      .WIDTH(64)
  ) u_pool (
      .clk  (clk),
      .we   (r_valid_q),
      .waddr({r_blk, recv_beat_q[r_id_q]}),
      .wdata(r_data_q),
      .re   (pool_re),
      .raddr(pool_raddr),
      .rdata(pool_rdata)
  );

  // --------------------------------------------------------------------------
  // Drain offers
  // --------------------------------------------------------------------------
  logic [CHANNELS-1:0]              held;
  logic [CHANNELS-1:0][BLOCK_W-1:0] drain_blk;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      held[c]         = drain_ptr_q[c] != recv_ptr_q[c];
      drain_blk[c]    = order_q[c][drain_ptr_q[c][BLOCK_W-1:0]];
      ops[c]          = '0;
      ops[c].valid    = held[c] && !stop[c] && !blk_err_q[drain_blk[c]];
      ops[c].kind     = OP_DRAIN;
      ops[c].addr     = blk_tcm_q[drain_blk[c]] + (ADDR_W'(drain_beat_q[c]) << 3);
      ops[c].buf_addr = {drain_blk[c], drain_beat_q[c]};
      ops[c].word     = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Block and pointer state
  // --------------------------------------------------------------------------
  logic [POOL_BLOCKS-1:0] release_blk;

  always_comb begin
    release_blk = '0;
    if (ar_drop || ar_deny) begin
      release_blk[ar_blk_q] = 1'b1;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (drain_take[c] && drain_beat_q[c] == blk_len_q[drain_blk[c]]) begin
        release_blk[drain_blk[c]] = 1'b1;
      end
      if (stop[c] && held[c]) begin
        release_blk[drain_blk[c]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      free_q       <= '1;
      blk_err_q    <= '0;
      issue_ptr_q  <= '0;
      recv_ptr_q   <= '0;
      drain_ptr_q  <= '0;
      recv_beat_q  <= '0;
      drain_beat_q <= '0;
    end else begin
      free_q <= (free_q & ~(load ? (POOL_BLOCKS'(1) << new_blk) : '0)) | release_blk;

      if (load) begin
        blk_err_q[new_blk] <= 1'b0;
        issue_ptr_q[pick_chan] <= issue_ptr_q[pick_chan] + PTR_W'(1);
      end
      if (ar_drop || ar_deny) begin
        issue_ptr_q[ar_chan_q] <= issue_ptr_q[ar_chan_q] - PTR_W'(1);
      end

      if (r_valid_q) begin
        if (r_err_q) begin
          blk_err_q[r_blk] <= 1'b1;
        end
        if (r_last_q) begin
          recv_ptr_q[r_id_q]  <= recv_ptr_q[r_id_q] + PTR_W'(1);
          recv_beat_q[r_id_q] <= '0;
        end else begin
          recv_beat_q[r_id_q] <= recv_beat_q[r_id_q] + BEAT_W'(1);
        end
      end

      for (int c = 0; c < CHANNELS; c++) begin
        if (stop[c] && held[c]) begin
          drain_ptr_q[c]  <= drain_ptr_q[c] + PTR_W'(1);
          drain_beat_q[c] <= '0;
        end else if (drain_take[c]) begin
          if (drain_beat_q[c] == blk_len_q[drain_blk[c]]) begin
            drain_ptr_q[c]  <= drain_ptr_q[c] + PTR_W'(1);
            drain_beat_q[c] <= '0;
          end else begin
            drain_beat_q[c] <= drain_beat_q[c] + BEAT_W'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      order_q[pick_chan][issue_ptr_q[pick_chan][BLOCK_W-1:0]] <= new_blk;
      blk_tcm_q[new_blk] <= bursts[pick_chan].tcm_addr;
      blk_sys_q[new_blk] <= bursts[pick_chan].sys_addr;
      blk_len_q[new_blk] <= bursts[pick_chan].len;
    end
  end

  // --------------------------------------------------------------------------
  // Events and occupancy
  // --------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      events[c] = '0;
      if (ar_deny && ar_chan_q == CH_W'(c)) begin
        events[c] = '{valid: 1'b1, cause: DMA_CAUSE_MPU_SYSTEM, addr: ar_addr_q};
      end else if (r_valid_q && r_last_q && r_bad && r_id_q == CH_W'(c)) begin
        events[c] = '{valid: 1'b1, cause: DMA_CAUSE_BUS_READ, addr: blk_sys_q[r_blk]};
      end
      quiet[c] = !(ar_valid_q && ar_chan_q == CH_W'(c)) && issue_ptr_q[c] == drain_ptr_q[c] &&
          !(r_valid_q && r_id_q == CH_W'(c));
    end
  end

  // A burst waits from its load until the bus takes its address. It is
  // pending from its load until its last beat has been received, because
  // only then has the slave performed it.
  logic [CHANNELS-1:0] in_flight;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      in_flight[c] = issue_ptr_q[c] != recv_ptr_q[c];
    end
  end

  assign waiting = ar_valid_q;
  assign pending = ar_valid_q || |in_flight;

endmodule

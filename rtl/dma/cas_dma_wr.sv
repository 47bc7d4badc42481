// ============================================================================
// cas_dma_wr.sv : write staging pool and system write bursts
// ============================================================================
module cas_dma_wr
  import cas_pkg::*;
  import cas_dma_pkg::*;
#(
    parameter bit BUILD_M = 1'b1
) (
    input  logic                                    clk,
    input  logic                                    rst,
    input  dma_burst_t [CHANNELS-1:0]               bursts,
    input  logic       [CHANNELS-1:0]               dirs,
    input  logic       [CHANNELS-1:0]               stop,
    input  logic       [CHANNELS-1:0][WEIGHT_W-1:0] weight,
    input  logic       [CHANNELS-1:0]               active,
    input  logic                                    hold,
    input  logic       [CHANNELS-1:0]               select,
    output logic       [CHANNELS-1:0]               offer,
    output logic       [CHANNELS-1:0]               burst_take,
    // Staging fill from the DTCM
    output dma_op_t    [CHANNELS-1:0]               ops,
    input  logic       [CHANNELS-1:0]               fill_take,
    // The descriptor word index is for the channel only
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_ret_t                                ret,
    /* verilator lint_on UNUSEDSIGNAL */
    // MPU lookup of a write burst
    output logic                                    lookup_req,
    input  logic                                    lookup_gnt,
    input  logic                                    allow,
    output logic       [  ADDR_W-1:0]               lookup_addr,
    output logic       [  ADDR_W-1:0]               lookup_last,
    output logic       [    CH_W-1:0]               lookup_chan,
    // Write request, data and response
    output logic                                    aw_valid,
    input  logic                                    aw_ready,
    output logic       [  ADDR_W-1:0]               aw_addr,
    output logic       [    CH_W-1:0]               aw_id,
    output logic       [  BEAT_W-1:0]               aw_len,
    output logic                                    w_valid,
    input  logic                                    w_ready,
    output logic       [        63:0]               w_data,
    output logic                                    w_last,
    input  logic                                    b_valid,
    input  logic       [    CH_W-1:0]               b_id,
    input  logic                                    b_err,
    output dma_event_t [CHANNELS-1:0]               events,
    output logic       [CHANNELS-1:0]               quiet,
    output logic                                    waiting,
    output logic                                    pending
);

  localparam int COUNT_W = BEAT_W + 1;
  localparam int PTR_W = BLOCK_W + 1;
  localparam int WRITES_W = $clog2(MAX_WRITES) + 1;
  localparam int JOB_PTR_W = $clog2(MAX_WRITES) + 1;
  // Three words in flight keep one beat a cycle going. The array has four
  // entries so that its pointers wrap on their own.
  localparam int WBUF_DEPTH = 3;
  localparam int WBUF_ENTRIES = 4;
  localparam int WBUF_W = 2;
  // Blocks a channel may hold that are not yet requested on the bus. The AHB5
  // bus of build N carries one burst at a time, so there a channel that
  // holds a second full block only keeps it from the others.
  localparam int STAGE_UNSENT = BUILD_M ? 2 : 1;

  typedef enum logic [1:0] {
    BLK_FREE = 2'd0,
    BLK_FILL = 2'd1,
    BLK_FULL = 2'd2,
    BLK_SEND = 2'd3
  } blk_e;

  typedef struct packed {
    logic [BLOCK_W-1:0] blk;
    logic [BEAT_W-1:0]  len;
  } job_t;

  // --------------------------------------------------------------------------
  // Pool blocks and per-channel block order
  // --------------------------------------------------------------------------
  blk_e [POOL_BLOCKS-1:0]                               blk_q;
  logic [POOL_BLOCKS-1:0][       CH_W-1:0]              blk_chan_q;
  logic [POOL_BLOCKS-1:0][     ADDR_W-1:0]              blk_tcm_q;
  logic [POOL_BLOCKS-1:0][     ADDR_W-1:0]              blk_sys_q;
  logic [POOL_BLOCKS-1:0][     BEAT_W-1:0]              blk_len_q;
  logic [POOL_BLOCKS-1:0][    COUNT_W-1:0]              blk_back_q;
  logic [   CHANNELS-1:0][POOL_BLOCKS-1:0][BLOCK_W-1:0] order_q;
  logic [   CHANNELS-1:0][      PTR_W-1:0]              take_ptr_q;
  logic [   CHANNELS-1:0][      PTR_W-1:0]              issue_ptr_q;
  logic [   CHANNELS-1:0][      PTR_W-1:0]              send_ptr_q;
  logic [   CHANNELS-1:0][     BEAT_W-1:0]              issue_beat_q;
  logic [       CH_W-1:0]                               alloc_ptr_q;

  // --------------------------------------------------------------------------
  // Block allotment, one a cycle
  // --------------------------------------------------------------------------
  // A channel holds at most STAGE_UNSENT blocks not yet requested on the bus,
  // and in build M takes the second only once the first has at most two words
  // left to ask of the DTCM. A channel of low weight therefore holds one block
  // while it fills, no channel hoards full blocks while the bus is busy, and
  // the rest of the pool serves the blocks on their way to the bus.
  logic [   CHANNELS-1:0][    BLOCK_W-1:0]              issue_blk;
  logic [   CHANNELS-1:0][    BLOCK_W-1:0]              send_blk;
  logic [   CHANNELS-1:0]                               room;
  logic [   CHANNELS-1:0]                               ask;
  logic [POOL_BLOCKS-1:0]                               free;
  logic                                                 any_free;
  logic [    BLOCK_W-1:0]                               new_blk;
  logic [   CHANNELS-1:0]                               grant;
  logic [       CH_W-1:0]                               grant_chan;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      logic [PTR_W-1:0] unissued;
      logic [PTR_W-1:0] unsent;
      unissued = take_ptr_q[c] - issue_ptr_q[c];
      unsent = take_ptr_q[c] - send_ptr_q[c];
      issue_blk[c] = order_q[c][issue_ptr_q[c][BLOCK_W-1:0]];
      send_blk[c] = order_q[c][send_ptr_q[c][BLOCK_W-1:0]];
      room[c]      = unsent < PTR_W'(STAGE_UNSENT) && (unissued == '0 ||
          (unissued == PTR_W'(1) &&
          {1'b0, issue_beat_q[c]} + COUNT_W'(1) >= {1'b0, blk_len_q[issue_blk[c]]}));
      ask[c] = bursts[c].valid && dirs[c] == DIR_TO_SYS && !stop[c] && room[c];
    end

    any_free = 1'b0;
    new_blk  = '0;
    for (int b = POOL_BLOCKS - 1; b >= 0; b--) begin
      free[b] = blk_q[b] == BLK_FREE;
      if (free[b]) begin
        any_free = 1'b1;
        new_blk  = BLOCK_W'(b);
      end
    end
  end

  always_comb begin
    logic [CH_W-1:0] index;
    logic            found;
    grant      = '0;
    grant_chan = '0;
    found      = 1'b0;
    for (int step = 0; step < CHANNELS; step++) begin
      index = alloc_ptr_q + CH_W'(step);
      if (!found && any_free && ask[index]) begin
        found        = 1'b1;
        grant[index] = 1'b1;
        grant_chan   = index;
      end
    end
  end

  assign burst_take = grant;

  // --------------------------------------------------------------------------
  // Fill offers
  // --------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      ops[c]          = '0;
      ops[c].valid    = issue_ptr_q[c] != take_ptr_q[c] && !stop[c];
      ops[c].kind     = OP_FILL;
      ops[c].addr     = blk_tcm_q[issue_blk[c]] + (ADDR_W'(issue_beat_q[c]) << 3);
      ops[c].buf_addr = {issue_blk[c], issue_beat_q[c]};
      ops[c].word     = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Write request pick
  // --------------------------------------------------------------------------
  logic [CHANNELS-1:0] want;
  logic [CHANNELS-1:0] pick;
  logic [    CH_W-1:0] pick_chan;
  logic [WRITES_W-1:0] writes_q;
  logic                load;

  logic                aw_valid_q;
  logic                aw_checked_q;
  logic                aw_asked_q;
  logic [    CH_W-1:0] aw_chan_q;
  logic [ BLOCK_W-1:0] aw_blk_q;
  logic [  ADDR_W-1:0] aw_addr_q;
  logic [  BEAT_W-1:0] aw_len_q;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      offer[c] = send_ptr_q[c] != issue_ptr_q[c] && blk_q[send_blk[c]] == BLK_FULL &&
          !stop[c] && writes_q < WRITES_W'(MAX_WRITES);
      want[c] = offer[c] && select[c];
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

  assign load = |pick && !aw_valid_q && writes_q < WRITES_W'(MAX_WRITES) && !hold;

  // --------------------------------------------------------------------------
  // Check, then request
  // --------------------------------------------------------------------------
  logic aw_drop;
  logic aw_deny;
  logic aw_pass;
  logic aw_done;

  // The MPU answers a lookup in the next cycle
  assign aw_drop = aw_valid_q && !aw_checked_q && stop[aw_chan_q];
  assign lookup_req = aw_valid_q && !aw_checked_q && !aw_asked_q;
  assign aw_deny = aw_asked_q && !stop[aw_chan_q] && !allow;
  assign aw_pass = aw_asked_q && !stop[aw_chan_q] && allow;
  assign lookup_addr = aw_addr_q;
  assign lookup_last = burst_last(aw_addr_q[ADDR_W-1:WORD_LSB], aw_len_q);
  assign lookup_chan = aw_chan_q;

  assign aw_valid = aw_valid_q && aw_checked_q;
  assign aw_addr = aw_addr_q;
  assign aw_id = aw_chan_q;
  assign aw_len = aw_len_q;
  assign aw_done = aw_valid && aw_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_valid_q   <= 1'b0;
      aw_checked_q <= 1'b0;
      aw_asked_q   <= 1'b0;
      aw_chan_q    <= '0;
      aw_blk_q     <= '0;
      aw_addr_q    <= '0;
      aw_len_q     <= '0;
    end else if (load) begin
      aw_valid_q   <= 1'b1;
      aw_checked_q <= 1'b0;
      aw_asked_q   <= 1'b0;
      aw_chan_q    <= pick_chan;
      aw_blk_q     <= send_blk[pick_chan];
      aw_addr_q    <= blk_sys_q[send_blk[pick_chan]];
      aw_len_q     <= blk_len_q[send_blk[pick_chan]];
    end else if (aw_drop || aw_deny || aw_done) begin
      aw_valid_q   <= 1'b0;
      aw_checked_q <= 1'b0;
      aw_asked_q   <= 1'b0;
    end else if (aw_pass) begin
      aw_checked_q <= 1'b1;
      aw_asked_q   <= 1'b0;
    end else if (lookup_req && lookup_gnt) begin
      aw_asked_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Write data jobs, in request order
  // --------------------------------------------------------------------------
  job_t [  MAX_WRITES-1:0]       job_q;
  logic [   JOB_PTR_W-1:0]       job_head_q;
  logic [   JOB_PTR_W-1:0]       job_tail_q;
  job_t                          job;
  logic                          job_ready;
  logic [      BEAT_W-1:0]       w_beat_q;
  logic                          w_read;
  logic                          w_read_last;
  logic                          w_inflight_q;
  logic                          w_inflight_last_q;
  logic [      WBUF_W-1:0]       wbuf_count_q;
  logic [      WBUF_W-1:0]       wbuf_head_q;
  logic [      WBUF_W-1:0]       wbuf_tail_q;
  logic [WBUF_ENTRIES-1:0][63:0] wbuf_data_q;
  logic [WBUF_ENTRIES-1:0]       wbuf_last_q;
  logic [            63:0]       stage_rdata;
  logic                          w_pop;

  assign job = job_q[job_head_q[JOB_PTR_W-2:0]];
  assign job_ready = job_head_q != job_tail_q;

  // A read is made only when the buffer has room for it and the one in flight
  assign w_read = job_ready && (WBUF_DEPTH'(wbuf_count_q) + WBUF_DEPTH'(w_inflight_q)) <
      WBUF_DEPTH'(WBUF_DEPTH);
  assign w_read_last = w_read && w_beat_q == job.len;
  assign w_pop = w_valid && w_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      job_head_q        <= '0;
      job_tail_q        <= '0;
      w_beat_q          <= '0;
      w_inflight_q      <= 1'b0;
      w_inflight_last_q <= 1'b0;
      wbuf_count_q      <= '0;
      wbuf_head_q       <= '0;
      wbuf_tail_q       <= '0;
    end else begin
      if (aw_done) begin
        job_tail_q <= job_tail_q + JOB_PTR_W'(1);
      end
      if (w_read_last) begin
        job_head_q <= job_head_q + JOB_PTR_W'(1);
        w_beat_q   <= '0;
      end else if (w_read) begin
        w_beat_q <= w_beat_q + BEAT_W'(1);
      end

      w_inflight_q      <= w_read;
      w_inflight_last_q <= w_read_last;

      if (w_inflight_q) begin
        wbuf_tail_q <= wbuf_tail_q + WBUF_W'(1);
      end
      if (w_pop) begin
        wbuf_head_q <= wbuf_head_q + WBUF_W'(1);
      end
      wbuf_count_q <= wbuf_count_q + WBUF_W'(w_inflight_q) - WBUF_W'(w_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_done) begin
      job_q[job_tail_q[JOB_PTR_W-2:0]] <= '{blk: aw_blk_q, len: aw_len_q};
    end
    if (w_inflight_q) begin
      wbuf_data_q[wbuf_tail_q] <= stage_rdata;
      wbuf_last_q[wbuf_tail_q] <= w_inflight_last_q;
    end
  end

  assign w_valid = wbuf_count_q != '0;
  assign w_data  = wbuf_data_q[wbuf_head_q];
  assign w_last  = wbuf_last_q[wbuf_head_q];

  // --------------------------------------------------------------------------
  // Staging pool
  // --------------------------------------------------------------------------
  // A block freed by a stopped channel can be taken by another channel while
  // the stopped channel's fills are still in the DTCM pipeline, so a return
  // is written only into a block that its channel is filling.
  logic [BLOCK_W-1:0] back_blk;
  logic               fill_back;

  assign back_blk = ret.buf_addr[BUF_ADDR_W-1-:BLOCK_W];
  assign fill_back = ret.valid && ret.kind == OP_FILL && blk_q[back_blk] == BLK_FILL &&
      blk_chan_q[back_blk] == ret.chan;

  cas_ram_1r1w #(
      .DEPTH(POOL_BLOCKS * BLOCK_BEATS),
      .WIDTH(64)
  ) u_stage (
      .clk  (clk),
      .we   (fill_back),
      .waddr(ret.buf_addr),
      .wdata(ret.data),
      .re   (w_read),
      .raddr({job.blk, w_beat_q}),
      .rdata(stage_rdata)
  );

  // --------------------------------------------------------------------------
  // Write responses, registered at the port
  // --------------------------------------------------------------------------
  logic                                            b_valid_q;
  logic [    CH_W-1:0]                             b_id_q;
  logic                                            b_err_q;
  logic [CHANNELS-1:0][  WRITES_W-1:0]             b_count_q;
  logic [CHANNELS-1:0][MAX_WRITES-1:0][ADDR_W-1:0] b_addr_q;
  logic [CHANNELS-1:0][ JOB_PTR_W-1:0]             b_head_q;
  logic [CHANNELS-1:0][ JOB_PTR_W-1:0]             b_tail_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_err_q   <= 1'b0;
    end else begin
      b_valid_q <= b_valid;
      b_id_q    <= b_id;
      b_err_q   <= b_err;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_done) begin
      b_addr_q[aw_chan_q][b_tail_q[aw_chan_q][JOB_PTR_W-2:0]] <= aw_addr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      writes_q  <= '0;
      b_count_q <= '0;
      b_head_q  <= '0;
      b_tail_q  <= '0;
    end else begin
      writes_q <= writes_q + WRITES_W'(aw_done) - WRITES_W'(b_valid_q);
      for (int c = 0; c < CHANNELS; c++) begin
        b_count_q[c] <= b_count_q[c] + WRITES_W'(aw_done && aw_chan_q == CH_W'(c)) -
            WRITES_W'(b_valid_q && b_id_q == CH_W'(c));
        if (aw_done && aw_chan_q == CH_W'(c)) begin
          b_tail_q[c] <= b_tail_q[c] + JOB_PTR_W'(1);
        end
        if (b_valid_q && b_id_q == CH_W'(c)) begin
          b_head_q[c] <= b_head_q[c] + JOB_PTR_W'(1);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Block and pointer state
  // --------------------------------------------------------------------------
  // A stopped channel gives up every block not yet requested on the bus, and
  // its order entries with them. Stop is applied last, so it wins over a
  // return that fills a block in the same cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      blk_q        <= '0;
      blk_back_q   <= '0;
      take_ptr_q   <= '0;
      issue_ptr_q  <= '0;
      send_ptr_q   <= '0;
      issue_beat_q <= '0;
      alloc_ptr_q  <= '0;
    end else begin
      if (|grant) begin
        blk_q[new_blk]         <= BLK_FILL;
        blk_back_q[new_blk]    <= '0;
        take_ptr_q[grant_chan] <= take_ptr_q[grant_chan] + PTR_W'(1);
        alloc_ptr_q            <= grant_chan + CH_W'(1);
      end

      if (fill_back) begin
        blk_back_q[back_blk] <= blk_back_q[back_blk] + COUNT_W'(1);
        if (blk_back_q[back_blk] == COUNT_W'(blk_len_q[back_blk])) begin
          blk_q[back_blk] <= BLK_FULL;
        end
      end

      if (load) begin
        blk_q[send_blk[pick_chan]] <= BLK_SEND;
        send_ptr_q[pick_chan]      <= send_ptr_q[pick_chan] + PTR_W'(1);
      end

      if (aw_drop || aw_deny) begin
        blk_q[aw_blk_q] <= BLK_FREE;
      end

      if (w_read_last) begin
        blk_q[job.blk] <= BLK_FREE;
      end

      for (int c = 0; c < CHANNELS; c++) begin
        if (fill_take[c]) begin
          if (issue_beat_q[c] == blk_len_q[issue_blk[c]]) begin
            issue_ptr_q[c]  <= issue_ptr_q[c] + PTR_W'(1);
            issue_beat_q[c] <= '0;
          end else begin
            issue_beat_q[c] <= issue_beat_q[c] + BEAT_W'(1);
          end
        end

        if (stop[c]) begin
          take_ptr_q[c]   <= send_ptr_q[c];
          issue_ptr_q[c]  <= send_ptr_q[c];
          issue_beat_q[c] <= '0;
        end
      end

      for (int b = 0; b < POOL_BLOCKS; b++) begin
        if (stop[blk_chan_q[b]] && (blk_q[b] == BLK_FILL || blk_q[b] == BLK_FULL)) begin
          blk_q[b] <= BLK_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|grant) begin
      order_q[grant_chan][take_ptr_q[grant_chan][BLOCK_W-1:0]] <= new_blk;
      blk_chan_q[new_blk] <= grant_chan;
      blk_tcm_q[new_blk] <= bursts[grant_chan].tcm_addr;
      blk_sys_q[new_blk] <= bursts[grant_chan].sys_addr;
      blk_len_q[new_blk] <= bursts[grant_chan].len;
    end
  end

  // --------------------------------------------------------------------------
  // Events and occupancy
  // --------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      events[c] = '0;
      if (aw_deny && aw_chan_q == CH_W'(c)) begin
        events[c] = '{valid: 1'b1, cause: DMA_CAUSE_MPU_SYSTEM, addr: aw_addr_q};
      end else if (b_valid_q && b_err_q && b_id_q == CH_W'(c)) begin
        events[c] = '{
            valid: 1'b1,
            cause: DMA_CAUSE_BUS_WRITE,
            addr: b_addr_q[c][b_head_q[c][JOB_PTR_W-2:0]]
        };
      end
      quiet[c] = b_count_q[c] == '0 && !(aw_valid_q && aw_chan_q == CH_W'(c));
      for (int b = 0; b < POOL_BLOCKS; b++) begin
        if (blk_q[b] != BLK_FREE && blk_chan_q[b] == CH_W'(c)) begin
          quiet[c] = 1'b0;
        end
      end
    end
  end

  // A burst waits from its load until the bus takes its address. It is
  // pending from its load until its response has been received, because
  // only then has the slave performed it.
  assign waiting = aw_valid_q;
  assign pending = aw_valid_q || writes_q != '0;

endmodule

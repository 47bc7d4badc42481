// ============================================================================
// cas_dma_tcm.sv : DTCM requester shared by the channels
// ============================================================================
module cas_dma_tcm
  import cas_pkg::*;
  import cas_dma_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M
) (
    input  logic                                                clk,
    input  logic                                                rst,
    input  dma_op_t              [  CHANNELS-1:0]               ops,
    input  logic                 [  CHANNELS-1:0]               stop,
    input  logic                 [  CHANNELS-1:0][WEIGHT_W-1:0] weight,
    input  logic                 [  CHANNELS-1:0]               active,
    input  logic                                                hold,
    output logic                 [  CHANNELS-1:0]               take,
    output logic                                                pool_re,
    output logic                 [BUF_ADDR_W-1:0]               pool_raddr,
    input  logic                 [          63:0]               pool_rdata,
    output logic                                                lookup_req,
    input  logic                                                lookup_gnt,
    input  logic                                                allow,
    output logic                 [    ADDR_W-1:0]               lookup_addr,
    output mpu_access_e                                         lookup_access,
    output logic                 [      CH_W-1:0]               lookup_chan,
           cas_dtcm_if.requester                                dtcm,
    output dma_ret_t                                            ret,
    output dma_event_t           [  CHANNELS-1:0]               events,
    output logic                 [  CHANNELS-1:0]               busy,
    output logic                                                pending
);

  localparam int BANK_W = $clog2(DTCM_BANKS);

  // --------------------------------------------------------------------------
  // Select, weighted fair pick
  // --------------------------------------------------------------------------
  // A busy channel has no DTCM work at each descriptor end and while the
  // data of its next read burst is on its way. It keeps the turns it misses
  // then, up to 32 turns of weight 1 behind the channel furthest ahead, and
  // takes them when it has work again, so its share holds under full load.
  logic [CHANNELS-1:0] want;
  logic [CHANNELS-1:0] pick;
  logic [    CH_W-1:0] pick_chan;
  logic                s1_free;
  logic                s0_take;

  // A channel in the middle of a read pool block drains it before any other
  // channel is served, so the block is free for the next read as soon as it
  // can be, and no newly arrived block holds back one half drained. Its
  // words count in its time as any.
  logic [CHANNELS-1:0] mid_block;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      want[c]      = ops[c].valid && !stop[c];
      mid_block[c] = ops[c].kind == OP_DRAIN && ops[c].buf_addr[BEAT_W-1:0] != '0;
    end
  end

  cas_dma_fair #(
      .BUSY_TURNS(32),
      .IDLE_TURNS(8)
  ) u_fair (
      .clk      (clk),
      .rst      (rst),
      .req      (want),
      .first    (mid_block),
      .active   (active),
      .weight   (weight),
      .take     (s0_take),
      .pick     (pick),
      .pick_chan(pick_chan)
  );

  assign s0_take = |pick && s1_free && !hold;
  assign take = s0_take ? pick : '0;

  dma_op_t picked;
  assign picked = ops[pick_chan];
  assign pool_re = s0_take && picked.valid && picked.kind == OP_DRAIN;
  assign pool_raddr = picked.buf_addr;

  // --------------------------------------------------------------------------
  // S1, MPU lookup asked
  // --------------------------------------------------------------------------
  logic                      s1_valid_q;
  logic    [       CH_W-1:0] s1_chan_q;
  dma_op_e                   s1_kind_q;
  logic    [     ADDR_W-1:0] s1_addr_q;
  logic    [ BUF_ADDR_W-1:0] s1_buf_q;
  logic    [DESC_WORD_W-1:0] s1_word_q;
  logic                      s1_fresh_q;
  logic    [           63:0] s1_data_q;
  logic    [           63:0] s1_data;

  logic                      s2_valid_q;
  logic                      s2_free;
  logic                      check_free;
  logic                      s1_drop;
  logic                      s1_ask;

  // Pool data arrives the cycle after the pick, so it is caught then
  assign s1_data = s1_fresh_q ? pool_rdata : s1_data_q;

  assign s2_free = !s2_valid_q || dtcm.gnt;
  assign s1_drop = s1_valid_q && stop[s1_chan_q];
  assign s1_ask = s1_valid_q && !s1_drop && lookup_gnt && check_free;
  assign s1_free = !s1_valid_q || s1_drop || s1_ask;

  assign lookup_req = s1_valid_q;
  assign lookup_addr = s1_addr_q;
  assign lookup_access = (s1_kind_q == OP_DRAIN) ? MPU_WRITE : MPU_READ;
  assign lookup_chan = s1_chan_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid_q <= 1'b0;
      s1_fresh_q <= 1'b0;
    end else begin
      if (s1_free) begin
        s1_valid_q <= s0_take;
        s1_fresh_q <= s0_take && picked.kind == OP_DRAIN;
      end else begin
        s1_fresh_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_free && s0_take) begin
      s1_chan_q <= pick_chan;
      s1_kind_q <= picked.kind;
      s1_addr_q <= picked.addr;
      s1_buf_q  <= picked.buf_addr;
      s1_word_q <= picked.word;
    end
    if (s1_fresh_q) begin
      s1_data_q <= pool_rdata;
    end
  end

  // --------------------------------------------------------------------------
  // Check, MPU answer
  // --------------------------------------------------------------------------
  // A lookup asked while the check stage cannot take the operation is asked
  // again, and its answer is not used. An allowed operation that S2 cannot
  // take yet keeps its answer here.
  logic                      check_valid_q;
  logic                      check_allowed_q;
  logic    [       CH_W-1:0] check_chan_q;
  dma_op_e                   check_kind_q;
  logic    [     ADDR_W-1:0] check_addr_q;
  logic    [ BUF_ADDR_W-1:0] check_buf_q;
  logic    [DESC_WORD_W-1:0] check_word_q;
  logic    [           63:0] check_data_q;
  logic                      check_ok;
  logic                      check_drop;
  logic                      check_deny;
  logic                      check_move;

  assign check_ok = check_allowed_q || allow;
  assign check_drop = check_valid_q && stop[check_chan_q];
  assign check_deny = check_valid_q && !check_drop && !check_ok;
  assign check_move = check_valid_q && !check_drop && check_ok && s2_free;
  assign check_free = !check_valid_q || check_drop || check_deny || check_move;

  always_ff @(posedge clk) begin
    if (rst) begin
      check_valid_q   <= 1'b0;
      check_allowed_q <= 1'b0;
    end else if (check_free) begin
      check_valid_q   <= s1_ask;
      check_allowed_q <= 1'b0;
    end else begin
      check_allowed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_ask) begin
      check_chan_q <= s1_chan_q;
      check_kind_q <= s1_kind_q;
      check_addr_q <= s1_addr_q;
      check_buf_q  <= s1_buf_q;
      check_word_q <= s1_word_q;
      check_data_q <= s1_data;
    end
  end


  // --------------------------------------------------------------------------
  // S2, request held until granted
  // --------------------------------------------------------------------------
  logic    [        CH_W-1:0] s2_chan_q;
  dma_op_e                    s2_kind_q;
  logic    [ROW_W+BANK_W-1:0] s2_index_q;
  logic    [  BUF_ADDR_W-1:0] s2_buf_q;
  logic    [ DESC_WORD_W-1:0] s2_word_q;
  logic    [            63:0] s2_data_q;
  logic                       s2_read;
  logic    [      BANK_W-1:0] s2_bank;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid_q <= 1'b0;
    end else if (check_move) begin
      s2_valid_q <= 1'b1;
    end else if (dtcm.gnt) begin
      s2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (check_move) begin
      s2_chan_q  <= check_chan_q;
      s2_kind_q  <= check_kind_q;
      s2_index_q <= check_addr_q[3+:ROW_W+BANK_W];
      s2_buf_q   <= check_buf_q;
      s2_word_q  <= check_word_q;
      s2_data_q  <= check_data_q;
    end
  end

  assign s2_read = s2_kind_q != OP_DRAIN;
  assign s2_bank = s2_index_q[BANK_W-1:0];

  always_comb begin
    dtcm.req = s2_valid_q;
    for (int b = 0; b < DTCM_BANKS; b++) begin
      dtcm.bank_sel[b] = s2_valid_q && s2_bank == BANK_W'(b);
      dtcm.row[b]      = s2_index_q[BANK_W+:ROW_W];
      dtcm.rd[b]       = {DTCM_HALVES{s2_read}};
      dtcm.be[b]       = s2_read ? 8'h00 : 8'hFF;
      dtcm.wdata[b]    = s2_data_q;
    end
  end

  // --------------------------------------------------------------------------
  // S3, read return
  // --------------------------------------------------------------------------
  logic                      s3_valid_q;
  logic    [       CH_W-1:0] s3_chan_q;
  dma_op_e                   s3_kind_q;
  logic    [ BUF_ADDR_W-1:0] s3_buf_q;
  logic    [DESC_WORD_W-1:0] s3_word_q;
  logic    [     BANK_W-1:0] s3_bank_q;
  logic    [ROW_W+BANK_W-1:0] s3_index_q;
  logic                      s3_error;

  always_ff @(posedge clk) begin
    if (rst) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && dtcm.gnt && s2_read;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q && dtcm.gnt) begin
      s3_chan_q <= s2_chan_q;
      s3_kind_q <= s2_kind_q;
      s3_buf_q  <= s2_buf_q;
      s3_word_q <= s2_word_q;
      s3_bank_q  <= s2_bank;
      s3_index_q <= s2_index_q;
    end
  end

  // An uncorrectable word is dropped here, so no burst that would carry it
  // is ever staged, and its channel stops through the error path.
  assign s3_error = dtcm.rvalid && |dtcm.rerr[s3_bank_q];

  // The read at S3 is older than the lookup at the check stage, so its error
  // goes first when both meet on one channel.
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      events[c] = '0;
      if (s3_error && s3_chan_q == CH_W'(c)) begin
        events[c].valid = 1'b1;
        events[c].cause = DMA_CAUSE_DATA_ERROR;
        events[c].addr  = DTCM_BASE | ADDR_W'({s3_index_q, 3'b000});
      end else if (check_deny && check_chan_q == CH_W'(c)) begin
        events[c].valid = 1'b1;
        events[c].cause = DMA_CAUSE_MPU_DTCM;
        events[c].addr  = check_addr_q;
      end
    end
  end

  always_comb begin
    ret          = '0;
    ret.valid    = dtcm.rvalid && !s3_error;
    ret.chan     = s3_chan_q;
    ret.kind     = s3_kind_q;
    ret.buf_addr = s3_buf_q;
    ret.word     = s3_word_q;
    ret.data     = dtcm.rdata[s3_bank_q];
  end

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      busy[c] = (s1_valid_q && s1_chan_q == CH_W'(c)) ||
          (check_valid_q && check_chan_q == CH_W'(c)) || (s2_valid_q && s2_chan_q == CH_W'(c)) ||
          (s3_valid_q && s3_chan_q == CH_W'(c));
    end
  end

  assign pending = s1_valid_q || check_valid_q || s2_valid_q;

endmodule

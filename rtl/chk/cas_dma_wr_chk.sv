// ============================================================================
// cas_dma_wr_chk.sv : DMA staging pool ownership assertions
// ============================================================================
module cas_dma_wr_chk
  import cas_dma_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_in,
    input logic [POOL_BLOCKS-1:0][            1:0]              blk,
    input logic [POOL_BLOCKS-1:0][       CH_W-1:0]              blk_chan,
    input logic [   CHANNELS-1:0][POOL_BLOCKS-1:0][BLOCK_W-1:0] order,
    input logic [   CHANNELS-1:0][      BLOCK_W:0]              take_ptr,
    input logic [   CHANNELS-1:0][      BLOCK_W:0]              issue_ptr,
    input logic [   CHANNELS-1:0][      BLOCK_W:0]              send_ptr,
    input logic                                                 aw_valid,
    input logic [            3:0]                               job_head,
    input logic [            3:0]                               job_tail,
    input logic                                                 fill_back,
    input logic [    BLOCK_W-1:0]                               back_blk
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

  localparam logic [1:0] BLK_FILL = 2'd1;
  localparam logic [1:0] BLK_FULL = 2'd2;
  localparam logic [1:0] BLK_SEND = 2'd3;
  localparam int COUNT_W = BLOCK_W + 1;

  // --------------------------------------------------------------------------
  // Blocks by state and owner
  // --------------------------------------------------------------------------
  logic [CHANNELS-1:0][COUNT_W-1:0] held;
  logic [CHANNELS-1:0][COUNT_W-1:0] listed;
  logic [CHANNELS-1:0][COUNT_W-1:0] unissued;
  logic [ COUNT_W-1:0]              sending;
  logic [ COUNT_W-1:0]              loaded;
  logic [CHANNELS-1:0]              order_owned;

  always_comb begin
    held    = '0;
    sending = '0;
    for (int b = 0; b < POOL_BLOCKS; b++) begin
      if (blk[b] == BLK_FILL || blk[b] == BLK_FULL) begin
        held[blk_chan[b]] = held[blk_chan[b]] + COUNT_W'(1);
      end
      if (blk[b] == BLK_SEND) begin
        sending = sending + COUNT_W'(1);
      end
    end
    loaded = COUNT_W'(aw_valid) + COUNT_W'(job_tail - job_head);
    for (int c = 0; c < CHANNELS; c++) begin
      logic [BLOCK_W-1:0] first;
      listed[c] = take_ptr[c] - send_ptr[c];
      unissued[c] = take_ptr[c] - issue_ptr[c];
      first = order[c][send_ptr[c][BLOCK_W-1:0]];
      order_owned[c] = listed[c] == '0 ||
          (blk_chan[first] == CH_W'(c) && (blk[first] == BLK_FILL || blk[first] == BLK_FULL));
    end
  end

  // --------------------------------------------------------------------------
  // Nothing lost or held twice
  // --------------------------------------------------------------------------
  // Every block a channel has taken and not yet sent is in its order list,
  // and every block on its way to the bus is the request or one write job.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_chan
    a_held_listed :
    assert property (@(posedge clk) disable iff (rst) held[c] == listed[c])
    else $error("channel %0d holds %0d staging blocks, %0d listed", c, held[c], listed[c]);

    a_issue_in_list :
    assert property (@(posedge clk) disable iff (rst) unissued[c] <= listed[c])
    else $error("channel %0d fill pointer outside its %0d blocks", c, listed[c]);

    a_oldest_owned :
    assert property (@(posedge clk) disable iff (rst) order_owned[c])
    else $error("channel %0d oldest staging block not its own", c);
  end

  a_sending_counted :
  assert property (@(posedge clk) disable iff (rst) sending == loaded)
  else $error("%0d staging blocks sending, %0d requests and jobs", sending, loaded);

  a_fill_into_filling :
  assert property (@(posedge clk) disable iff (rst) fill_back |-> blk[back_blk] == BLK_FILL)
  else $error("staging fill into block %0d, not filling", back_blk);

endmodule

// ============================================================================
// cas_dma_pkg.sv : DMA channel, descriptor and buffer definitions
// ============================================================================
package cas_dma_pkg;
  import cas_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int CHANNELS = 4;
  localparam int CH_W = 2;
  localparam int BLOCK_BEATS = 8;
  localparam int BEAT_W = 3;
  localparam int POOL_BLOCKS = 8;
  localparam int BLOCK_W = 3;
  localparam int BUF_ADDR_W = 6;
  localparam int MAX_WRITES = 8;
  localparam int WORD_BYTES = 8;
  localparam int DESC_WORDS = 4;
  localparam int DESC_WORD_W = 2;
  localparam int ROWS_W = 16;
  localparam int WEIGHT_W = 4;
  localparam int CAUSE_W = 4;

  // --------------------------------------------------------------------------
  // Descriptor, four 64-bit words
  // --------------------------------------------------------------------------
  localparam int DESC_BYTES = DESC_WORDS * WORD_BYTES;
  localparam int CTRL_DIR = 0;
  localparam int CTRL_IRQ = 1;
  localparam int CTRL_LAST = 2;

  // Direction: 0 moves DTCM to system memory, 1 moves system memory to DTCM
  localparam logic DIR_TO_SYS = 1'b0;
  localparam logic DIR_TO_TCM = 1'b1;

  // --------------------------------------------------------------------------
  // Error causes
  // --------------------------------------------------------------------------
  typedef enum logic [CAUSE_W-1:0] {
    DMA_CAUSE_NONE       = 4'd0,
    DMA_CAUSE_ABORT      = 4'd1,
    DMA_CAUSE_DESC_PTR   = 4'd2,
    DMA_CAUSE_FORMAT     = 4'd3,
    DMA_CAUSE_RANGE      = 4'd4,
    DMA_CAUSE_MPU_DTCM   = 4'd5,
    DMA_CAUSE_MPU_SYSTEM = 4'd6,
    DMA_CAUSE_BUS_READ   = 4'd7,
    DMA_CAUSE_BUS_WRITE  = 4'd8,
    DMA_CAUSE_DATA_ERROR = 4'd9
  } dma_cause_e;

  typedef struct packed {
    logic              valid;
    dma_cause_e        cause;
    logic [ADDR_W-1:0] addr;
  } dma_event_t;

  // --------------------------------------------------------------------------
  // Bursts and TCM operations
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] tcm_addr;
    logic [ADDR_W-1:0] sys_addr;
    logic [BEAT_W-1:0] len;
  } dma_burst_t;

  typedef enum logic [1:0] {
    OP_DESC  = 2'd0,
    OP_FILL  = 2'd1,
    OP_DRAIN = 2'd2
  } dma_op_e;

  typedef struct packed {
    logic                   valid;
    dma_op_e                kind;
    logic [ADDR_W-1:0]      addr;
    logic [BUF_ADDR_W-1:0]  buf_addr;
    logic [DESC_WORD_W-1:0] word;
  } dma_op_t;

  typedef struct packed {
    logic                   valid;
    logic [CH_W-1:0]        chan;
    dma_op_e                kind;
    logic [BUF_ADDR_W-1:0]  buf_addr;
    logic [DESC_WORD_W-1:0] word;
    logic [63:0]            data;
  } dma_ret_t;

  // --------------------------------------------------------------------------
  // Register page, channel c at 0x40 * c
  // --------------------------------------------------------------------------
  localparam int CH_STRIDE_LSB = 6;
  localparam logic [5:0] DMA_CTRL = 6'h00;
  localparam logic [5:0] DMA_STATUS = 6'h04;
  localparam logic [5:0] DMA_DESC_PTR = 6'h08;
  localparam logic [5:0] DMA_CUR_DESC = 6'h0C;
  localparam logic [5:0] DMA_ERR_ADDR = 6'h10;
  localparam logic [5:0] DMA_DOMAIN = 6'h14;
  localparam logic [5:0] DMA_WEIGHT = 6'h18;

  localparam int CTRL_START = 0;
  localparam int CTRL_ABORT = 1;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_DONE = 1;
  localparam int STATUS_ERROR = 2;
  localparam int STATUS_CAUSE = 8;

  // --------------------------------------------------------------------------
  // Last byte of a system burst
  // --------------------------------------------------------------------------
  localparam int WORD_LSB = 3;
  localparam int BLOCK_LSB = WORD_LSB + BEAT_W;

  // A burst never crosses 64 bytes, so only the beat field is added. One that
  // did would get a last byte below its first, which the MPU refuses.
  function automatic logic [ADDR_W-1:0] burst_last(logic [ADDR_W-1:WORD_LSB] first,
                                                   logic [BEAT_W-1:0] len);
    logic [BEAT_W:0] beat;
    beat = {1'b0, first[BLOCK_LSB-1:WORD_LSB]} + {1'b0, len};
    if (beat[BEAT_W]) begin
      return {first[ADDR_W-1:BLOCK_LSB], BLOCK_LSB'(0)};
    end
    return {first[ADDR_W-1:BLOCK_LSB], beat[BEAT_W-1:0], WORD_LSB'(WORD_BYTES - 1)};
  endfunction

endpackage

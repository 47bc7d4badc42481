// ============================================================================
// cas_dma_regs.sv : DMA register page
// ============================================================================
module cas_dma_regs
  import cas_pkg::*;
  import cas_dma_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst,
           cas_regbus_if.slave                              dma_rb,
    input  logic                                            mpu_lock,
    output logic               [CHANNELS-1:0]               start,
    output logic               [CHANNELS-1:0]               abort,
    output logic               [CHANNELS-1:0][  ADDR_W-1:0] desc_ptr,
    output logic               [CHANNELS-1:0][DOMAIN_W-1:0] domain,
    output logic               [CHANNELS-1:0][WEIGHT_W-1:0] weight,
    input  logic               [CHANNELS-1:0]               busy,
    input  logic               [CHANNELS-1:0]               done_flag,
    input  logic               [CHANNELS-1:0]               error_flag,
    input  dma_cause_e         [CHANNELS-1:0]               cause,
    input  logic               [CHANNELS-1:0][  ADDR_W-1:0] cur_desc,
    input  logic               [CHANNELS-1:0][  ADDR_W-1:0] err_addr
);

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  logic [CH_W-1:0] chan;
  logic [     5:0] reg_offset;
  logic            in_page;
  logic            mapped;
  logic            read_only;
  logic            locked;
  logic            write;

  assign chan = dma_rb.addr[CH_STRIDE_LSB+:CH_W];
  assign reg_offset = dma_rb.addr[5:0];
  assign in_page = dma_rb.addr[RB_ADDR_W-1-:4] == PAGE_DMA &&
      dma_rb.addr[11:CH_STRIDE_LSB+CH_W] == '0;

  always_comb begin
    mapped    = 1'b0;
    read_only = 1'b0;
    case (reg_offset)
      DMA_CTRL, DMA_DESC_PTR, DMA_DOMAIN, DMA_WEIGHT: mapped = in_page;
      DMA_STATUS, DMA_CUR_DESC, DMA_ERR_ADDR: begin
        mapped    = in_page;
        read_only = 1'b1;
      end
      default: mapped = 1'b0;
    endcase
  end

  // Host writes to a channel domain are frozen by the MPU lock
  assign locked = dma_rb.host && mpu_lock && reg_offset == DMA_DOMAIN;

  assign dma_rb.ready = 1'b1;
  assign dma_rb.err = dma_rb.req && (!mapped || (!dma_rb.host && !dma_rb.priv) ||
      (dma_rb.we && (read_only || locked)));
  assign write = dma_rb.req && dma_rb.we && dma_rb.ready && dma_rb.commit && !dma_rb.err;

  // Only the arbiter promises a cycle to the core, never a page
  assign dma_rb.promise = 1'b0;

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  logic [31:0] status;

  always_comb begin
    status                        = '0;
    status[STATUS_BUSY]           = busy[chan];
    status[STATUS_DONE]           = done_flag[chan];
    status[STATUS_ERROR]          = error_flag[chan];
    status[STATUS_CAUSE+:CAUSE_W] = cause[chan];

    case (reg_offset)
      DMA_STATUS:   dma_rb.rdata = status;
      DMA_DESC_PTR: dma_rb.rdata = desc_ptr[chan];
      DMA_CUR_DESC: dma_rb.rdata = cur_desc[chan];
      DMA_ERR_ADDR: dma_rb.rdata = err_addr[chan];
      DMA_DOMAIN:   dma_rb.rdata = 32'(domain[chan]);
      DMA_WEIGHT:   dma_rb.rdata = 32'(weight[chan]);
      default:      dma_rb.rdata = '0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      start    <= '0;
      abort    <= '0;
      desc_ptr <= '0;
      domain   <= '0;
      for (int c = 0; c < CHANNELS; c++) begin
        weight[c] <= WEIGHT_W'(1);
      end
    end else begin
      start <= '0;
      abort <= '0;
      if (write) begin
        case (reg_offset)
          DMA_CTRL: begin
            start[chan] <= dma_rb.wdata[CTRL_START];
            abort[chan] <= dma_rb.wdata[CTRL_ABORT];
          end
          DMA_DESC_PTR: desc_ptr[chan] <= dma_rb.wdata;
          DMA_DOMAIN: domain[chan] <= dma_rb.wdata[DOMAIN_W-1:0];
          DMA_WEIGHT: begin
            weight[chan] <= (dma_rb.wdata[WEIGHT_W-1:0] == '0) ? WEIGHT_W'(1) :
                dma_rb.wdata[WEIGHT_W-1:0];
          end
          default: ;
        endcase
      end
    end
  end

endmodule

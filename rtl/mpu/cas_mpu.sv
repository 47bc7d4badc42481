// ============================================================================
// cas_mpu.sv : MPU regions, privilege, trap and interrupt registers
// ============================================================================
module cas_mpu
  import cas_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst,
    input  logic                            core_rst,
           cas_regbus_if.slave              mpu_rb,
           cas_mpu_if.mpu                   fetch,
           cas_mpu_if.mpu                   ls0,
           cas_mpu_if.mpu                   ls1,
           cas_mpu_if.mpu                   dma,
           cas_mpu_if.mpu                   host,
    input  trap_req_t                       trap_req,
    output trap_sts_t                       trap_sts,
    input  logic         [     IRQ_EXT-1:0] irq,
    input  logic         [IRQ_CHANNELS-1:0] dma_done,
    input  logic         [IRQ_CHANNELS-1:0] dma_err,
    input  logic                            doorbell,
    input  logic                            ecc_irq,
    input  logic                            ls_pending,
    input  logic                            host_pending,
    input  logic                            dma_pending,
    output logic                            mpu_lock,
    output logic                            mpu_changed,
    output logic                            fault,
    output logic               [ADDR_W-1:0] fault_addr,
    output logic               [      31:0] fault_synd
);

  localparam int GRAN_W = 26;
  localparam int GRAN_LSB = ADDR_W - GRAN_W;
  localparam int USER_W = 3 * DOMAINS;
  localparam int CAUSE_W = 5;
  localparam int PC_LSB = 2;
  localparam int SYND_FIRST = 8;
  localparam int INT_BIT = 31;

  typedef enum logic [1:0] {
    FIELD_BASE  = 2'd0,
    FIELD_LIMIT = 2'd1,
    FIELD_SUP   = 2'd2,
    FIELD_USER  = 2'd3
  } rgn_field_e;

  // STATUS bit positions
  localparam int ST_IE = 0;
  localparam int ST_PIE = 1;
  localparam int ST_PRIV = 2;
  localparam int ST_PPRIV = 3;
  localparam int ST_PDOMAIN = 8;

  // ==========================================================================
  // State
  // ==========================================================================
  logic                                     enable_q;
  logic                                     lock_q;
  logic       [MPU_REGIONS-1:0]             rgn_en_q;
  logic       [MPU_REGIONS-1:0][GRAN_W-1:0] rgn_first_q;
  logic       [MPU_REGIONS-1:0][GRAN_W-1:0] rgn_last_q;
  logic       [MPU_REGIONS-1:0][       2:0] rgn_sup_q;
  logic       [MPU_REGIONS-1:0][USER_W-1:0] rgn_user_q;

  logic       [ADDR_W-1:PC_LSB]             epc_q;
  logic                                     cause_int_q;
  logic       [    CAUSE_W-1:0]             cause_q;
  logic       [           31:0]             tval_q;
  logic                                     ie_q;
  logic                                     pie_q;
  logic                                     priv_q;
  logic                                     ppriv_q;
  logic       [   DOMAIN_W-1:0]             pdomain_q;
  logic       [ADDR_W-1:PC_LSB]             tvec_q;
  logic       [   DOMAIN_W-1:0]             domain_q;
  logic       [           31:0]             scratch_q;
  logic                                     stopped_q;

  // ==========================================================================
  // Register bus decode
  // ==========================================================================
  logic       [            3:0]             page;
  logic       [           11:0]             offset;
  logic                                     on_mpu;
  logic                                     on_trap;
  logic                                     on_irq;
  logic                                     ctrl_hit;
  logic                                     rgn_hit;
  logic       [            3:0]             rgn_index;
  rgn_field_e                               rgn_field;
  logic                                     trap_hit;
  logic       [           11:0]             trap_reg;
  logic                                     mapped;
  logic                                     write;
  logic                                     mpu_write;
  logic                                     trap_write;
  logic                                     irq_write;
  logic                                     irq_known;
  logic                                     irq_read_only;
  logic       [           31:0]             irq_rdata;
  logic                                     refused;

  assign page = mpu_rb.addr[RB_ADDR_W-1-:4];
  assign offset = mpu_rb.addr[11:0];
  assign on_mpu = page == PAGE_MPU;
  assign on_trap = page == PAGE_TRAP;
  assign on_irq = page == PAGE_IRQ;
  assign ctrl_hit = offset == MPU_CTRL;
  assign rgn_hit = offset[11:8] == MPU_REGION[11:8] && offset[1:0] == 2'b00;
  assign rgn_index = offset[7:4];
  assign rgn_field = rgn_field_e'(offset[3:2]);
  assign trap_reg = {offset[11:2], 2'b00};
  assign trap_hit = offset[1:0] == 2'b00 && trap_reg <= TRAP_SCRATCH;
  assign mapped = (on_mpu && (ctrl_hit || rgn_hit)) || (on_trap && trap_hit) ||
      (on_irq && irq_known);

  // Refusals
  always_comb begin
    refused = !mapped || (!mpu_rb.host && !mpu_rb.priv);
    if ((on_mpu || on_irq) && mpu_rb.we && mpu_rb.host && lock_q) refused = 1'b1;
    if (on_irq && mpu_rb.we && irq_read_only) refused = 1'b1;
    if ((on_trap || on_irq) && core_rst) refused = 1'b1;
  end

  assign mpu_rb.err = mpu_rb.req && refused;

  // An MPU write waits until every access checked under the old settings is done
  assign mpu_rb.ready = !(on_mpu && mpu_rb.we && !mpu_rb.err &&
      (ls_pending || host_pending || dma_pending));

  // Only the arbiter promises a cycle to the core, never a page
  assign mpu_rb.promise = 1'b0;

  assign write = mpu_rb.req && mpu_rb.we && mpu_rb.ready && mpu_rb.commit && !mpu_rb.err;
  assign mpu_write = write && on_mpu;
  assign trap_write = write && on_trap;
  assign irq_write = write && on_irq;

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  logic [31:0] status;

  always_comb begin
    status                       = '0;
    status[ST_IE]                = ie_q;
    status[ST_PIE]               = pie_q;
    status[ST_PRIV]              = priv_q;
    status[ST_PPRIV]             = ppriv_q;
    status[ST_PDOMAIN+:DOMAIN_W] = pdomain_q;
  end

  always_comb begin
    mpu_rb.rdata = '0;
    if (on_mpu && ctrl_hit) begin
      mpu_rb.rdata = {30'b0, lock_q, enable_q};
    end else if (on_mpu && rgn_hit) begin
      case (rgn_field)
        FIELD_BASE:  mpu_rb.rdata = {rgn_first_q[rgn_index], 5'b0, rgn_en_q[rgn_index]};
        FIELD_LIMIT: mpu_rb.rdata = {rgn_last_q[rgn_index], 6'b0};
        FIELD_SUP:   mpu_rb.rdata = 32'(rgn_sup_q[rgn_index]);
        default:     mpu_rb.rdata = 32'(rgn_user_q[rgn_index]);
      endcase
    end else if (on_trap) begin
      case (trap_reg)
        TRAP_EPC:     mpu_rb.rdata = {epc_q, 2'b00};
        TRAP_CAUSE:   mpu_rb.rdata = {cause_int_q, 26'b0, cause_q};
        TRAP_TVAL:    mpu_rb.rdata = tval_q;
        TRAP_STATUS:  mpu_rb.rdata = status;
        TRAP_TVEC:    mpu_rb.rdata = {tvec_q, 2'b00};
        TRAP_DOMAIN:  mpu_rb.rdata = 32'(domain_q);
        TRAP_SCRATCH: mpu_rb.rdata = scratch_q;
        default:      mpu_rb.rdata = '0;
      endcase
    end else if (on_irq) begin
      mpu_rb.rdata = irq_rdata;
    end
  end

  // ==========================================================================
  // MPU registers
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst) begin
      enable_q    <= 1'b0;
      lock_q      <= 1'b0;
      rgn_en_q    <= '0;
      rgn_first_q <= '0;
      rgn_last_q  <= '0;
      rgn_sup_q   <= '0;
      rgn_user_q  <= '0;
    end else if (mpu_write) begin
      if (ctrl_hit) begin
        enable_q <= mpu_rb.wdata[0];
        lock_q   <= lock_q || mpu_rb.wdata[1];
      end else begin
        case (rgn_field)
          FIELD_BASE: begin
            rgn_first_q[rgn_index] <= mpu_rb.wdata[ADDR_W-1:GRAN_LSB];
            rgn_en_q[rgn_index]    <= mpu_rb.wdata[0];
          end
          FIELD_LIMIT: rgn_last_q[rgn_index] <= mpu_rb.wdata[ADDR_W-1:GRAN_LSB];
          FIELD_SUP:   rgn_sup_q[rgn_index] <= mpu_rb.wdata[2:0];
          default:     rgn_user_q[rgn_index] <= mpu_rb.wdata[USER_W-1:0];
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      mpu_changed <= 1'b0;
    end else begin
      mpu_changed <= mpu_write;
    end
  end

  assign mpu_lock = lock_q;

  // ==========================================================================
  // Trap registers
  // ==========================================================================
  logic [ADDR_W-1:PC_LSB] epc_d;
  logic                   cause_int_d;
  logic [    CAUSE_W-1:0] cause_d;
  logic [           31:0] tval_d;
  logic                   ie_d;
  logic                   pie_d;
  logic                   priv_d;
  logic                   ppriv_d;
  logic [   DOMAIN_W-1:0] pdomain_d;
  logic [ADDR_W-1:PC_LSB] tvec_d;
  logic [   DOMAIN_W-1:0] domain_d;
  logic [           31:0] scratch_d;
  logic                   double_fault;
  logic                   entry;
  logic                   pop;

  assign double_fault = trap_req.trap && trap_req.fault && (!ie_q || trap_req.stop) && !stopped_q;
  assign entry        = trap_req.trap && trap_req.intr && !stopped_q;
  // A RETT pops on CAUSE.INTERRUPT as it stood before its bundle, so that a
  // TRAP_CAUSE write in the same bundle does not reach the pop or NEST_FAULT.
  assign pop          = trap_req.rett && !stopped_q && cause_int_q;

  // Register writes first, then trap entry or return on top, because a TRAP
  // or RETT bundle commits its other syllables before it changes mode.
  always_comb begin
    epc_d       = epc_q;
    cause_int_d = cause_int_q;
    cause_d     = cause_q;
    tval_d      = tval_q;
    ie_d        = ie_q;
    pie_d       = pie_q;
    priv_d      = priv_q;
    ppriv_d     = ppriv_q;
    pdomain_d   = pdomain_q;
    tvec_d      = tvec_q;
    domain_d    = domain_q;
    scratch_d   = scratch_q;

    if (trap_write) begin
      case (trap_reg)
        TRAP_EPC:    epc_d = mpu_rb.wdata[ADDR_W-1:PC_LSB];
        TRAP_CAUSE: begin
          cause_int_d = mpu_rb.wdata[INT_BIT];
          cause_d     = mpu_rb.wdata[CAUSE_W-1:0];
        end
        TRAP_TVAL:   tval_d = mpu_rb.wdata;
        TRAP_STATUS: begin
          ie_d      = mpu_rb.wdata[ST_IE];
          pie_d     = mpu_rb.wdata[ST_PIE];
          ppriv_d   = mpu_rb.wdata[ST_PPRIV];
          pdomain_d = mpu_rb.wdata[ST_PDOMAIN+:DOMAIN_W];
        end
        TRAP_TVEC:   tvec_d = mpu_rb.wdata[ADDR_W-1:PC_LSB];
        TRAP_DOMAIN: domain_d = mpu_rb.wdata[DOMAIN_W-1:0];
        default:     scratch_d = mpu_rb.wdata;
      endcase
    end

    if (trap_req.trap && !stopped_q && !double_fault) begin
      epc_d       = trap_req.epc[ADDR_W-1:PC_LSB];
      cause_int_d = trap_req.intr;
      cause_d     = trap_req.intr ? trap_req.irq_source : trap_req.cause;
      tval_d      = trap_req.tval;
      ppriv_d     = priv_d;
      pie_d       = ie_d;
      pdomain_d   = domain_d;
      ie_d        = 1'b0;
      priv_d      = 1'b1;
    end else if (trap_req.rett && !stopped_q) begin
      priv_d   = ppriv_d;
      ie_d     = pie_d;
      domain_d = pdomain_d;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || core_rst) begin
      epc_q       <= '0;
      cause_int_q <= 1'b0;
      cause_q     <= '0;
      tval_q      <= '0;
      ie_q        <= 1'b0;
      pie_q       <= 1'b0;
      priv_q      <= 1'b1;
      ppriv_q     <= 1'b0;
      pdomain_q   <= '0;
      tvec_q      <= '0;
      domain_q    <= '0;
      scratch_q   <= '0;
      stopped_q   <= 1'b0;
    end else begin
      epc_q       <= epc_d;
      cause_int_q <= cause_int_d;
      cause_q     <= cause_d;
      tval_q      <= tval_d;
      ie_q        <= ie_d;
      pie_q       <= pie_d;
      priv_q      <= priv_d;
      ppriv_q     <= ppriv_d;
      pdomain_q   <= pdomain_d;
      tvec_q      <= tvec_d;
      domain_q    <= domain_d;
      scratch_q   <= scratch_d;
      stopped_q   <= stopped_q || double_fault;
    end
  end

  // --------------------------------------------------------------------------
  // Double-fault record for the host
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      fault_addr <= '0;
      fault_synd <= '0;
    end else if (double_fault) begin
      fault_addr <= trap_req.epc;
      fault_synd <= '0;
      fault_synd[31] <= 1'b1;
      fault_synd[SYND_FIRST+:CAUSE_W] <= cause_q;
      fault_synd[CAUSE_W-1:0] <= trap_req.cause;
    end
  end

  assign fault            = stopped_q;

  assign trap_sts.priv    = priv_q;
  assign trap_sts.domain  = domain_q;
  assign trap_sts.ie      = ie_q;
  assign trap_sts.tvec    = {tvec_q, 2'b00};
  assign trap_sts.epc     = {epc_q, 2'b00};
  assign trap_sts.stopped = stopped_q;
  assign trap_sts.cause_int = cause_int_q;

  // ==========================================================================
  // Interrupt controller
  // ==========================================================================
  cas_irq u_irq (
      .clk          (clk),
      .rst          (rst || core_rst),
      .ext          (irq),
      .dma_done     (dma_done),
      .dma_err      (dma_err),
      .doorbell     (doorbell),
      .ecc          (ecc_irq),
      .reg_offset   (offset),
      .reg_write    (irq_write),
      .reg_wdata    (mpu_rb.wdata),
      .reg_known    (irq_known),
      .reg_read_only(irq_read_only),
      .reg_rdata    (irq_rdata),
      .entry        (entry),
      .pop          (pop),
      .irq_valid    (trap_sts.irq_valid),
      .irq_source   (trap_sts.irq_source),
      .nest_empty   (trap_sts.nest_empty)
  );

  // ==========================================================================
  // Lookup ports
  // ==========================================================================
  cas_mpu_lookup #(
      .GRAN_W(GRAN_W)
  ) u_fetch (
      .enable   (enable_q),
      .rgn_en   (rgn_en_q),
      .rgn_first(rgn_first_q),
      .rgn_last (rgn_last_q),
      .rgn_sup  (rgn_sup_q),
      .rgn_user (rgn_user_q),
      .port     (fetch)
  );

  cas_mpu_lookup #(
      .GRAN_W(GRAN_W),
      .WINDOW(1'b1)
  ) u_ls0 (
      .enable   (enable_q),
      .rgn_en   (rgn_en_q),
      .rgn_first(rgn_first_q),
      .rgn_last (rgn_last_q),
      .rgn_sup  (rgn_sup_q),
      .rgn_user (rgn_user_q),
      .port     (ls0)
  );

  cas_mpu_lookup #(
      .GRAN_W(GRAN_W),
      .WINDOW(1'b1)
  ) u_ls1 (
      .enable   (enable_q),
      .rgn_en   (rgn_en_q),
      .rgn_first(rgn_first_q),
      .rgn_last (rgn_last_q),
      .rgn_sup  (rgn_sup_q),
      .rgn_user (rgn_user_q),
      .port     (ls1)
  );

  // --------------------------------------------------------------------------
  // DMA lookup, answered in the next cycle
  // --------------------------------------------------------------------------
  // The answer is registered so that no path runs from the DMA through the
  // region compare and back. The DMA keeps every asked lookup in pending until
  // its answer is used, so no MPU write falls between a lookup and its answer.
  cas_mpu_if dma_check ();

  logic dma_allow_q;

  assign dma_check.valid      = dma.valid;
  assign dma_check.addr_first = dma.addr_first;
  assign dma_check.addr_last  = dma.addr_last;
  assign dma_check.access     = dma.access;
  assign dma_check.priv       = dma.priv;
  assign dma_check.domain     = dma.domain;

  cas_mpu_lookup #(
      .GRAN_W(GRAN_W)
  ) u_dma (
      .enable   (enable_q),
      .rgn_en   (rgn_en_q),
      .rgn_first(rgn_first_q),
      .rgn_last (rgn_last_q),
      .rgn_sup  (rgn_sup_q),
      .rgn_user (rgn_user_q),
      .port     (dma_check)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      dma_allow_q <= 1'b1;
    end else begin
      dma_allow_q <= dma_check.allow;
    end
  end

  assign dma.allow = dma_allow_q;

  cas_mpu_lookup #(
      .GRAN_W(GRAN_W)
  ) u_host (
      .enable   (enable_q),
      .rgn_en   (rgn_en_q),
      .rgn_first(rgn_first_q),
      .rgn_last (rgn_last_q),
      .rgn_sup  (rgn_sup_q),
      .rgn_user (rgn_user_q),
      .port     (host)
  );

endmodule

// ============================================================================
// cas_dma.sv : four-channel DMA engine
// ============================================================================
module cas_dma
  import cas_pkg::*;
  import cas_dma_pkg::*;
#(
    parameter bit BUILD_M = 1'b1,
    parameter int ROW_W   = DTCM_ROW_W_M
) (
    input  logic                                clk,
    input  logic                                rst,
           cas_regbus_if.slave                  dma_rb,
           cas_dtcm_if.requester                dtcm,
           cas_mpu_if.requester                 mpu,
           cas_sysbus_if.master                 sysbus,
    input  logic                                mpu_lock,
    output logic                                pending,
    output logic                 [CHANNELS-1:0] done,
    output logic                 [CHANNELS-1:0] err
);

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic       [CHANNELS-1:0]               start;
  logic       [CHANNELS-1:0]               abort;
  logic       [CHANNELS-1:0][  ADDR_W-1:0] desc_ptr;
  logic       [CHANNELS-1:0][DOMAIN_W-1:0] domain;
  logic       [CHANNELS-1:0][WEIGHT_W-1:0] weight;
  logic       [CHANNELS-1:0]               busy;
  logic       [CHANNELS-1:0]               done_flag;
  logic       [CHANNELS-1:0]               error_flag;
  dma_cause_e [CHANNELS-1:0]               cause;
  logic       [CHANNELS-1:0][  ADDR_W-1:0] cur_desc;
  logic       [CHANNELS-1:0][  ADDR_W-1:0] err_addr;

  cas_dma_regs u_regs (
      .clk       (clk),
      .rst       (rst),
      .dma_rb    (dma_rb),
      .mpu_lock  (mpu_lock),
      .start     (start),
      .abort     (abort),
      .desc_ptr  (desc_ptr),
      .domain    (domain),
      .weight    (weight),
      .busy      (busy),
      .done_flag (done_flag),
      .error_flag(error_flag),
      .cause     (cause),
      .cur_desc  (cur_desc),
      .err_addr  (err_addr)
  );

  // ==========================================================================
  // Channels
  // ==========================================================================
  dma_event_t [CHANNELS-1:0] tcm_events;
  dma_event_t [CHANNELS-1:0] read_events;
  dma_event_t [CHANNELS-1:0] write_events;
  dma_ret_t                  ret;
  dma_op_t    [CHANNELS-1:0] desc_ops;
  dma_op_t    [CHANNELS-1:0] fill_ops;
  dma_op_t    [CHANNELS-1:0] drain_ops;
  dma_op_t    [CHANNELS-1:0] ops;
  logic       [CHANNELS-1:0] take;
  logic       [CHANNELS-1:0] desc_take;
  logic       [CHANNELS-1:0] fill_take;
  logic       [CHANNELS-1:0] drain_take;
  dma_burst_t [CHANNELS-1:0] bursts;
  logic       [CHANNELS-1:0] dirs;
  logic       [CHANNELS-1:0] read_take;
  logic       [CHANNELS-1:0] write_take;
  logic       [CHANNELS-1:0] quiet;
  logic       [CHANNELS-1:0] read_quiet;
  logic       [CHANNELS-1:0] write_quiet;
  logic       [CHANNELS-1:0] tcm_busy;
  logic       [CHANNELS-1:0] stop;
  logic       [CHANNELS-1:0] running;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_chan
    cas_dma_chan #(
        .ROW_W(ROW_W),
        .CHAN (CH_W'(c))
    ) u_chan (
        .clk        (clk),
        .rst        (rst),
        .start      (start[c]),
        .abort      (abort[c]),
        .desc_ptr   (desc_ptr[c]),
        .tcm_event  (tcm_events[c]),
        .read_event (read_events[c]),
        .write_event(write_events[c]),
        .ret        (ret),
        .desc_op    (desc_ops[c]),
        .desc_take  (desc_take[c]),
        .burst      (bursts[c]),
        .dir        (dirs[c]),
        .burst_take (read_take[c] || write_take[c]),
        .quiet      (quiet[c]),
        .stop       (stop[c]),
        .busy       (busy[c]),
        .done_flag  (done_flag[c]),
        .error_flag (error_flag[c]),
        .cause      (cause[c]),
        .cur_desc   (cur_desc[c]),
        .err_addr   (err_addr[c]),
        .done_pulse (done[c]),
        .err_pulse  (err[c])
    );
  end

  // A running channel is busy and not stopping. The weighted picks keep the
  // turns it misses while it briefly has nothing to offer.
  assign running = busy & ~stop;

  // Each channel has one kind of DTCM work at a time
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (desc_ops[c].valid) begin
        ops[c] = desc_ops[c];
      end else if (fill_ops[c].valid) begin
        ops[c] = fill_ops[c];
      end else begin
        ops[c] = drain_ops[c];
      end
      desc_take[c]  = take[c] && ops[c].kind == OP_DESC;
      fill_take[c]  = take[c] && ops[c].kind == OP_FILL;
      drain_take[c] = take[c] && ops[c].kind == OP_DRAIN;
      quiet[c]      = read_quiet[c] && write_quiet[c] && !tcm_busy[c];
    end
  end

  // ==========================================================================
  // MPU lookup port, read bursts first, then write bursts, then the DTCM
  // ==========================================================================
  // The port is given from registered state only. A requester whose channel
  // stops drops its access and ignores the answer. DTCM words are aligned, so
  // the last byte of a word is taken without an adder.
  logic                     rd_lookup_req;
  logic        [ADDR_W-1:0] rd_lookup_addr;
  logic        [ADDR_W-1:0] rd_lookup_last;
  logic        [  CH_W-1:0] rd_lookup_chan;
  logic                     wr_lookup_req;
  logic        [ADDR_W-1:0] wr_lookup_addr;
  logic        [ADDR_W-1:0] wr_lookup_last;
  logic        [  CH_W-1:0] wr_lookup_chan;
  logic                     tcm_lookup_req;
  logic        [ADDR_W-1:0] tcm_lookup_addr;
  mpu_access_e              tcm_lookup_access;
  logic        [  CH_W-1:0] tcm_lookup_chan;
  logic                     rd_lookup_gnt;
  logic                     wr_lookup_gnt;
  logic                     tcm_lookup_gnt;
  logic        [  CH_W-1:0] lookup_chan;

  assign rd_lookup_gnt  = rd_lookup_req;
  assign wr_lookup_gnt  = wr_lookup_req && !rd_lookup_req;
  assign tcm_lookup_gnt = tcm_lookup_req && !rd_lookup_req && !wr_lookup_req;

  always_comb begin
    mpu.valid  = rd_lookup_req || wr_lookup_req || tcm_lookup_req;
    mpu.priv   = 1'b0;
    mpu.window = 1'b0;
    if (rd_lookup_req) begin
      mpu.addr_first = rd_lookup_addr;
      mpu.addr_last  = rd_lookup_last;
      mpu.access     = MPU_READ;
      lookup_chan    = rd_lookup_chan;
    end else if (wr_lookup_req) begin
      mpu.addr_first = wr_lookup_addr;
      mpu.addr_last  = wr_lookup_last;
      mpu.access     = MPU_WRITE;
      lookup_chan    = wr_lookup_chan;
    end else begin
      mpu.addr_first = tcm_lookup_addr;
      mpu.addr_last  = {tcm_lookup_addr[ADDR_W-1:WORD_LSB], WORD_LSB'(WORD_BYTES - 1)};
      mpu.access     = tcm_lookup_access;
      lookup_chan    = tcm_lookup_chan;
    end
    mpu.domain = domain[lookup_chan];
  end

  // ==========================================================================
  // Pending accesses and the hold that lets an MPU write through
  // ==========================================================================
  // An MPU write waits for pending to fall. While it waits, drain is high and
  // nothing new starts, so pending falls once the accesses already checked
  // have been performed, however long the slave takes. At any other time
  // every channel goes on, so a slow slave is never stopped.
  logic tcm_pending;
  logic rd_pending;
  logic wr_pending;
  // Read by the joint pick of build N only
  /* verilator lint_off UNUSEDSIGNAL */
  logic rd_waiting;
  logic wr_waiting;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hold;

  assign pending = tcm_pending || rd_pending || wr_pending || sysbus.held;

  // Nothing new starts while drain is high. Once the bus has answered a core
  // MPU page write ready, pending therefore stays low for the cycle after, in
  // which the core commits it.
  assign hold    = dma_rb.drain;

  // ==========================================================================
  // Order of system bursts
  // ==========================================================================
  // The AXI4 bus of build M has separate read and write channels, each with
  // its own weighted pick. The AHB5 bus of build N carries one burst at a
  // time, so there one fair pick orders reads and writes together, and a
  // burst is loaded only when no other waits to be taken by the bridge.
  logic [CHANNELS-1:0] read_select;
  logic [CHANNELS-1:0] write_select;

  // Read by the joint pick of build N only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHANNELS-1:0] read_offer;
  logic [CHANNELS-1:0] write_offer;
  /* verilator lint_on UNUSEDSIGNAL */

  if (BUILD_M) begin : g_split_order
    assign read_select  = '1;
    assign write_select = '1;
  end else begin : g_joint_order
    logic [CHANNELS-1:0] joint_pick;
    logic                joint_free;

    // Only the one-hot pick is used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    CH_W-1:0] joint_chan;
    /* verilator lint_on UNUSEDSIGNAL */

    assign joint_free = !rd_waiting && !wr_waiting && !hold;

    cas_dma_fair u_fair (
        .clk      (clk),
        .rst      (rst),
        .req      (joint_free ? (read_offer | write_offer) : '0),
        .first    ('0),
        .active   (running),
        .weight   (weight),
        .take     (joint_free && |joint_pick),
        .pick     (joint_pick),
        .pick_chan(joint_chan)
    );

    assign read_select  = joint_free ? joint_pick : '0;
    assign write_select = joint_free ? joint_pick : '0;
  end

  // ==========================================================================
  // DTCM requester
  // ==========================================================================
  logic                  pool_re;
  logic [BUF_ADDR_W-1:0] pool_raddr;
  logic [          63:0] pool_rdata;

  cas_dma_tcm #(
      .ROW_W(ROW_W)
  ) u_tcm (
      .clk          (clk),
      .rst          (rst),
      .ops          (ops),
      .stop         (stop),
      .weight       (weight),
      .active       (running),
      .hold         (hold),
      .take         (take),
      .pool_re      (pool_re),
      .pool_raddr   (pool_raddr),
      .pool_rdata   (pool_rdata),
      .lookup_req   (tcm_lookup_req),
      .lookup_gnt   (tcm_lookup_gnt),
      .allow        (mpu.allow),
      .lookup_addr  (tcm_lookup_addr),
      .lookup_access(tcm_lookup_access),
      .lookup_chan  (tcm_lookup_chan),
      .dtcm         (dtcm),
      .ret          (ret),
      .events       (tcm_events),
      .busy         (tcm_busy),
      .pending      (tcm_pending)
  );

  // ==========================================================================
  // System reads
  // ==========================================================================
  // ==========================================================================
  // System-bus IDs and protection
  // ==========================================================================
  // The channel is the ID, and IDs above the channels belong to others on the
  // bus, whose responses never reach the engine.
  logic [CH_W-1:0] ar_chan;
  logic [CH_W-1:0] aw_chan;
  logic            unused_id;

  assign sysbus.ar_id   = SYS_ID_W'(ar_chan);
  assign sysbus.aw_id   = SYS_ID_W'(aw_chan);
  assign sysbus.ar_prot = PROT_DMA;
  assign sysbus.aw_prot = PROT_DMA;
  assign unused_id      = ^{sysbus.r_id[SYS_ID_W-1:CH_W], sysbus.b_id[SYS_ID_W-1:CH_W]};

  cas_dma_rd u_rd (
      .clk        (clk),
      .rst        (rst),
      .bursts     (bursts),
      .dirs       (dirs),
      .stop       (stop),
      .weight     (weight),
      .active     (running),
      .hold       (hold),
      .select     (read_select),
      .offer      (read_offer),
      .burst_take (read_take),
      .lookup_req (rd_lookup_req),
      .lookup_gnt (rd_lookup_gnt),
      .allow      (mpu.allow),
      .lookup_addr(rd_lookup_addr),
      .lookup_last(rd_lookup_last),
      .lookup_chan(rd_lookup_chan),
      .ar_valid   (sysbus.ar_valid),
      .ar_ready   (sysbus.ar_ready),
      .ar_addr    (sysbus.ar_addr),
      .ar_id      (ar_chan),
      .ar_len     (sysbus.ar_len),
      .r_valid    (sysbus.r_valid),
      .r_id       (sysbus.r_id[CH_W-1:0]),
      .r_data     (sysbus.r_data),
      .r_last     (sysbus.r_last),
      .r_err      (sysbus.r_err),
      .ops        (drain_ops),
      .drain_take (drain_take),
      .pool_re    (pool_re),
      .pool_raddr (pool_raddr),
      .pool_rdata (pool_rdata),
      .events     (read_events),
      .quiet      (read_quiet),
      .waiting    (rd_waiting),
      .pending    (rd_pending)
  );

  // ==========================================================================
  // System writes
  // ==========================================================================
  cas_dma_wr #(
      .BUILD_M(BUILD_M)
  ) u_wr (
      .clk        (clk),
      .rst        (rst),
      .bursts     (bursts),
      .dirs       (dirs),
      .stop       (stop),
      .weight     (weight),
      .active     (running),
      .hold       (hold),
      .select     (write_select),
      .offer      (write_offer),
      .burst_take (write_take),
      .ops        (fill_ops),
      .fill_take  (fill_take),
      .ret        (ret),
      .lookup_req (wr_lookup_req),
      .lookup_gnt (wr_lookup_gnt),
      .allow      (mpu.allow),
      .lookup_addr(wr_lookup_addr),
      .lookup_last(wr_lookup_last),
      .lookup_chan(wr_lookup_chan),
      .aw_valid   (sysbus.aw_valid),
      .aw_ready   (sysbus.aw_ready),
      .aw_addr    (sysbus.aw_addr),
      .aw_id      (aw_chan),
      .aw_len     (sysbus.aw_len),
      .w_valid    (sysbus.w_valid),
      .w_ready    (sysbus.w_ready),
      .w_data     (sysbus.w_data),
      .w_last     (sysbus.w_last),
      .b_valid    (sysbus.b_valid),
      .b_id       (sysbus.b_id[CH_W-1:0]),
      .b_err      (sysbus.b_err),
      .events     (write_events),
      .quiet      (write_quiet),
      .waiting    (wr_waiting),
      .pending    (wr_pending)
  );

endmodule

// ============================================================================
// cas_mpu_prop.sv : MPU register, lock and fault state proof harness
// ============================================================================
module cas_mpu_prop
  import cas_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input logic                      core_rst,
    input logic                      rb_req,
    input logic                      rb_we,
    input logic      [RB_ADDR_W-1:0] rb_addr,
    input logic      [         31:0] rb_wdata,
    input logic                      rb_priv,
    input logic                      rb_host,
    input logic                      rb_commit,
    input trap_req_t                 trap_req,
    input logic                      ls_pending,
    input logic                      host_pending,
    input logic                      dma_pending,
    input logic      [  IRQ_EXT-1:0] irq,
    input logic      [IRQ_CHANNELS-1:0] dma_done,
    input logic      [IRQ_CHANNELS-1:0] dma_err,
    input logic                      doorbell,
    input logic                      dma_valid,
    input logic      [   ADDR_W-1:0] dma_first,
    input logic      [   ADDR_W-1:0] dma_last,
    input mpu_access_e               dma_access,
    input logic      [ DOMAIN_W-1:0] dma_domain
);

  // ==========================================================================
  // MPU
  // ==========================================================================
  trap_sts_t              trap_sts;
  logic                   mpu_lock;
  logic                   mpu_changed;
  logic                   fault;
  logic      [ADDR_W-1:0] fault_addr;
  logic      [      31:0] fault_synd;
  logic      [      31:0] rb_rdata;

  cas_regbus_if mpu_rb ();
  cas_mpu_if fetch_if ();
  cas_mpu_if ls0_if ();
  cas_mpu_if ls1_if ();
  cas_mpu_if dma_if ();
  cas_mpu_if host_if ();

  assign mpu_rb.req    = rb_req;
  assign mpu_rb.we     = rb_we;
  assign mpu_rb.addr   = rb_addr;
  assign mpu_rb.wdata  = rb_wdata;
  assign mpu_rb.priv   = rb_priv;
  assign mpu_rb.host   = rb_host;
  assign mpu_rb.commit = rb_commit;
  assign rb_rdata      = mpu_rb.rdata;

  assign dma_if.valid      = dma_valid;
  assign dma_if.addr_first = dma_first;
  assign dma_if.addr_last  = dma_last;
  assign dma_if.access     = dma_access;
  assign dma_if.priv       = 1'b0;
  assign dma_if.domain     = dma_domain;

  cas_mpu u_mpu (
      .clk         (clk),
      .rst         (rst),
      .core_rst    (core_rst),
      .mpu_rb      (mpu_rb),
      .fetch       (fetch_if),
      .ls0         (ls0_if),
      .ls1         (ls1_if),
      .dma         (dma_if),
      .host        (host_if),
      .trap_req    (trap_req),
      .trap_sts    (trap_sts),
      .irq         (irq),
      .dma_done    (dma_done),
      .dma_err     (dma_err),
      .doorbell    (doorbell),
      .ls_pending  (ls_pending),
      .host_pending(host_pending),
      .dma_pending (dma_pending),
      .mpu_lock    (mpu_lock),
      .mpu_changed (mpu_changed),
      .fault       (fault),
      .fault_addr  (fault_addr),
      .fault_synd  (fault_synd)
  );

  // The region registers are read inside the MPU, where the lookups see them
  localparam int SETTINGS_W = 2 + MPU_REGIONS * (1 + 26 + 26 + 3 + 3 * DOMAINS);

  logic [SETTINGS_W-1:0] settings;

  assign settings = {
    u_mpu.enable_q,
    u_mpu.lock_q,
    u_mpu.rgn_en_q,
    u_mpu.rgn_first_q,
    u_mpu.rgn_last_q,
    u_mpu.rgn_sup_q,
    u_mpu.rgn_user_q
  };

  // --------------------------------------------------------------------------
  // DMA answer reference
  // --------------------------------------------------------------------------
  // The lookup module is proved by its own harness. Here the DMA answer is
  // compared with that module's answer to the request and settings of the
  // cycle before.
  cas_mpu_if reference_if ();

  logic reference_allow_q;

  assign reference_if.valid      = dma_valid;
  assign reference_if.addr_first = dma_first;
  assign reference_if.addr_last  = dma_last;
  assign reference_if.access     = dma_access;
  assign reference_if.priv       = 1'b0;
  assign reference_if.domain     = dma_domain;

  cas_mpu_lookup #(
      .GRAN_W(26)
  ) u_reference (
      .enable   (u_mpu.enable_q),
      .rgn_en   (u_mpu.rgn_en_q),
      .rgn_first(u_mpu.rgn_first_q),
      .rgn_last (u_mpu.rgn_last_q),
      .rgn_sup  (u_mpu.rgn_sup_q),
      .rgn_user (u_mpu.rgn_user_q),
      .port     (reference_if)
  );

  always_ff @(posedge clk) begin
    reference_allow_q <= reference_if.allow;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (rst);
  end

  // --------------------------------------------------------------------------
  // Previous cycle
  // --------------------------------------------------------------------------
  logic                  rst_q;
  logic                  core_rst_q;
  logic [SETTINGS_W-1:0] settings_q;
  logic                  pending_q;
  logic                  host_write_q;
  logic                  lock_q;
  logic                  fault_q;

  always_ff @(posedge clk) begin
    rst_q        <= rst;
    core_rst_q   <= core_rst;
    settings_q   <= settings;
    pending_q    <= ls_pending || host_pending || dma_pending;
    host_write_q <= rb_req && rb_we && rb_host;
    lock_q       <= mpu_lock;
    fault_q      <= fault;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_no_write_while_pending :
  assert property (@(posedge clk) first_q || rst_q || !pending_q || settings == settings_q);

  a_locked_host_write :
  assert property (@(posedge clk) first_q || rst_q || !lock_q || !host_write_q ||
      settings == settings_q);

  a_lock_held :
  assert property (@(posedge clk) first_q || rst_q || !lock_q || mpu_lock);

  a_dma_answer :
  assert property (@(posedge clk) first_q || rst_q || dma_if.allow == reference_allow_q);

  a_fault_held :
  assert property (@(posedge clk) first_q || rst_q || core_rst_q || !fault_q || fault);

endmodule

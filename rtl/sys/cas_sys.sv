// ============================================================================
// cas_sys.sv : host port, register bus, system and debug
// ============================================================================
module cas_sys
  import cas_pkg::*;
  import cas_sys_pkg::*;
#(
    parameter bit BUILD_M = 1'b1
) (
    input logic clk,
    input logic rst,

    // Host AXI4 slave
    input  logic [AXI_ID_W-1:0] s_axi_awid,
    input  logic [        31:0] s_axi_awaddr,
    input  logic [         7:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [        31:0] s_axi_wdata,
    input  logic [         3:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    input  logic [AXI_ID_W-1:0] s_axi_arid,
    input  logic [        31:0] s_axi_araddr,
    input  logic [         7:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    output logic [AXI_ID_W-1:0] s_axi_rid,
    output logic [        31:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,

    // Register bus
    cas_regbus_if.slave  core_rb,
    cas_regbus_if.master loop_rb,
    cas_regbus_if.master mpu_rb,
    cas_regbus_if.master dma_rb,
    cas_regbus_if.master ecc_rb,

    // Host memory ports
           cas_dtcm_if.requester                dtcm_host,
           cas_itcm_host_if.host                itcm_host,
           cas_mpu_if.requester                 mpu_host,
    input  logic                                mpu_lock,
    output arb_cfg_t                            arb_cfg,
    output logic                 [DOMAIN_W-1:0] host_domain,
    output logic                                host_pending,

    // Core control
    output logic                core_rst,
    output run_ctl_t            run_ctl,
    input  run_sts_t            run_sts,
    output dbg_reg_req_t        dbg_reg,
    input  logic         [31:0] dbg_rdata,

    // DMA events
    input logic [3:0] dma_done,
    input logic [3:0] dma_err,
    input logic       ecc_corrected,
    input logic       ecc_uncorrectable,

    // Instruction cache
    output icache_ctl_t icache_ctl,
    input  icache_sts_t icache_sts,

    // Core doorbell and status outputs
    output logic        doorbell,
    output logic        host_irq,
    output logic        halted,
    output logic        fault,
    output logic [31:0] fault_addr,
    output logic [31:0] fault_synd
);

  // --------------------------------------------------------------------------
  // Internal buses
  // --------------------------------------------------------------------------
  cas_regbus_if host_rb ();
  cas_regbus_if sys_rb ();
  cas_regbus_if dbg_rb ();

  host_beat_t host_beat;
  logic       host_beat_valid;
  logic       host_beat_ready;
  host_done_t host_done;
  logic       host_done_valid;
  logic       host_mem_pending;
  logic       mpu_drain;

  assign host_pending = host_mem_pending;

  // --------------------------------------------------------------------------
  // Core reset and status
  // --------------------------------------------------------------------------
  logic        core_reset_bit;
  halt_cause_e status_cause;

  always_ff @(posedge clk) begin
    if (rst) begin
      core_rst <= 1'b1;
    end else begin
      core_rst <= core_reset_bit;
    end
  end

  // The fault state reads as halted for debug, with cause DEBUG
  assign halted       = run_sts.halted || run_sts.fault || core_rst;
  assign fault        = run_sts.fault && !core_rst;
  assign status_cause = core_rst ? HALT_RESET :
                        (run_sts.fault && !run_sts.halted) ? HALT_DEBUG : run_sts.halt_cause;

  // --------------------------------------------------------------------------
  // Host AXI4 slave
  // --------------------------------------------------------------------------
  cas_axi_slave u_axi_slave (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .beat         (host_beat),
      .beat_valid   (host_beat_valid),
      .beat_ready   (host_beat_ready),
      .done         (host_done),
      .done_valid   (host_done_valid)
  );

  cas_host_access #(
      .BUILD_M(BUILD_M)
  ) u_host_access (
      .clk        (clk),
      .rst        (rst),
      .beat       (host_beat),
      .beat_valid (host_beat_valid),
      .beat_ready (host_beat_ready),
      .done       (host_done),
      .done_valid (host_done_valid),
      .host_domain(host_domain),
      .hold_check (mpu_drain),
      .mem_pending(host_mem_pending),
      .dtcm_host  (dtcm_host),
      .itcm_host  (itcm_host),
      .mpu_host   (mpu_host),
      .host_rb    (host_rb)
  );

  // --------------------------------------------------------------------------
  // Register bus
  // --------------------------------------------------------------------------
  cas_regbus_arb u_regbus_arb (
      .clk             (clk),
      .rst             (rst),
      .core_rb         (core_rb),
      .host_rb         (host_rb),
      .sys_rb          (sys_rb),
      .dbg_rb          (dbg_rb),
      .loop_rb         (loop_rb),
      .mpu_rb          (mpu_rb),
      .dma_rb          (dma_rb),
      .ecc_rb          (ecc_rb),
      .host_mem_pending(host_mem_pending),
      .mpu_drain       (mpu_drain)
  );

  // --------------------------------------------------------------------------
  // SYS and DBG pages
  // --------------------------------------------------------------------------
  cas_sys_regs u_sys_regs (
      .clk            (clk),
      .rst            (rst),
      .rb             (sys_rb),
      .status_halted  (halted),
      .status_fault   (fault),
      .status_cause   (status_cause),
      .core_in_reset  (core_rst),
      .core_fault_addr(run_sts.fault_addr),
      .core_fault_synd(run_sts.fault_synd),
      .mpu_lock       (mpu_lock),
      .dma_done       (dma_done),
      .dma_err          (dma_err),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .core_reset     (core_reset_bit),
      .start_pc       (run_ctl.start_pc),
      .host_domain    (host_domain),
      .arb_cfg        (arb_cfg),
      .icache_ctl     (icache_ctl),
      .icache_sts     (icache_sts),
      .doorbell       (doorbell),
      .host_irq       (host_irq),
      .fault_addr     (fault_addr),
      .fault_synd     (fault_synd)
  );

  cas_dbg_regs u_dbg_regs (
      .clk          (clk),
      .rst          (rst),
      .rb           (dbg_rb),
      .status_halted(halted),
      .status_cause (status_cause),
      .core_in_reset(core_rst),
      .core_pc      (run_sts.pc),
      .halt_req     (run_ctl.halt_req),
      .resume       (run_ctl.resume),
      .step         (run_ctl.step),
      .set_pc       (run_ctl.set_pc),
      .dbg_pc       (run_ctl.dbg_pc),
      .bp_en        (run_ctl.bp_en),
      .bp_addr      (run_ctl.bp_addr),
      .dbg_reg      (dbg_reg),
      .dbg_rdata    (dbg_rdata)
  );

endmodule

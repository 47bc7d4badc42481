// ============================================================================
// cas_dsp.sv : core, memories, MPU and system unit
// ============================================================================
module cas_dsp
  import cas_pkg::*;
#(
    parameter bit BUILD_M = 1'b1,
    parameter int ROW_W   = DTCM_ROW_W_M
) (
    input  logic        clk,
    input  logic        rst,

    // Host AXI4 slave
    input  logic [3:0]  s_axi_awid,
    input  logic [31:0] s_axi_awaddr,
    input  logic [7:0]  s_axi_awlen,
    input  logic [2:0]  s_axi_awsize,
    input  logic [1:0]  s_axi_awburst,
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [31:0] s_axi_wdata,
    input  logic [3:0]  s_axi_wstrb,
    input  logic        s_axi_wlast,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    output logic [3:0]  s_axi_bid,
    output logic [1:0]  s_axi_bresp,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    input  logic [3:0]  s_axi_arid,
    input  logic [31:0] s_axi_araddr,
    input  logic [7:0]  s_axi_arlen,
    input  logic [2:0]  s_axi_arsize,
    input  logic [1:0]  s_axi_arburst,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    output logic [3:0]  s_axi_rid,
    output logic [31:0] s_axi_rdata,
    output logic [1:0]  s_axi_rresp,
    output logic        s_axi_rlast,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,

    // System bus of the DMA and the cache, to the build's bridge
    cas_sysbus_if.master sys_bus,

    // Interrupt lines, asynchronous
    input  logic [IRQ_EXT-1:0] irq,

    // Status
    output logic        host_irq,
    output logic        halted,
    output logic        fault,
    output logic [31:0] fault_addr,
    output logic [31:0] fault_synd
);

  // --------------------------------------------------------------------------
  // Internal ports
  // --------------------------------------------------------------------------
  cas_dtcm_if #(.ROW_W(ROW_W)) dtcm_ls0 ();
  cas_dtcm_if #(.ROW_W(ROW_W)) dtcm_ls1 ();
  cas_dtcm_if #(.ROW_W(ROW_W)) dtcm_dma ();
  cas_dtcm_if #(.ROW_W(ROW_W)) dtcm_host ();

  cas_mpu_if mpu_fetch ();
  cas_mpu_if mpu_ls0 ();
  cas_mpu_if mpu_ls1 ();
  cas_mpu_if mpu_dma ();
  cas_mpu_if mpu_host ();

  cas_regbus_if core_rb ();
  cas_regbus_if loop_rb ();
  cas_regbus_if mpu_rb ();
  cas_regbus_if dma_rb ();
  cas_regbus_if ecc_rb ();

  cas_itcm_host_if itcm_host ();

  cas_sysbus_if dma_sys ();
  cas_refill_if refill_bus ();

  arb_cfg_t                 arb_cfg;
  logic [DOMAIN_W-1:0]      host_domain;
  logic                     core_rst;
  run_ctl_t                 run_ctl;
  run_sts_t                 run_sts;
  dbg_reg_req_t             dbg_reg;
  logic [31:0]              dbg_rdata;
  trap_req_t                trap_req;
  trap_sts_t                trap_sts;
  logic                     mpu_changed;
  logic                     mpu_lock;
  logic                     ls_pending;
  logic                     host_pending;
  logic                     core_halted;
  halt_cause_e              halt_cause;
  logic [ADDR_W-1:0]        halt_pc;
  logic                     mpu_fault;
  logic [31:0]              mpu_fault_addr;
  logic [31:0]              mpu_fault_synd;
  trace_t                   trace;
  logic                     dma_pending;
  logic [3:0]               dma_done;
  logic [3:0]               dma_err;
  logic [NUM_REQ-1:0]       arb_urgent;
  logic [NUM_REQ-1:0][7:0]  arb_wait;
  logic [IRQ_EXT-1:0]       irq_sync;
  logic                     doorbell;
  logic                     ecc_corrected;
  logic                     ecc_uncorrectable;
  logic                     ecc_pending;
  icache_ctl_t              icache_ctl;
  icache_sts_t              icache_sts;

  // --------------------------------------------------------------------------
  // Core
  // --------------------------------------------------------------------------
  cas_core #(
      .BUILD_M(BUILD_M),
      .ROW_W  (ROW_W)
  ) u_core (
      .clk        (clk),
      .rst        (rst),
      .core_rst   (core_rst),
      .mpu_fetch  (mpu_fetch),
      .mpu_ls0    (mpu_ls0),
      .mpu_ls1    (mpu_ls1),
      .dtcm_ls0   (dtcm_ls0),
      .dtcm_ls1   (dtcm_ls1),
      .core_rb    (core_rb),
      .loop_rb    (loop_rb),
      .itcm_host  (itcm_host),
      .refill     (refill_bus),
      .icache_ctl (icache_ctl),
      .icache_sts (icache_sts),
      .trap_req   (trap_req),
      .trap_sts   (trap_sts),
      .mpu_changed(mpu_changed),
      .ls_pending (ls_pending),
      .run_ctl    (run_ctl),
      .halted     (core_halted),
      .halt_cause (halt_cause),
      .halt_pc    (halt_pc),
      .dbg_reg    (dbg_reg),
      .dbg_rdata  (dbg_rdata),
      .trace      (trace)
  );

  // --------------------------------------------------------------------------
  // Data TCM
  // --------------------------------------------------------------------------
  cas_dtcm #(
      .ROW_W(ROW_W)
  ) u_dtcm (
      .clk              (clk),
      .rst              (rst),
      .ls_rst           (core_rst),
      .ls0              (dtcm_ls0),
      .ls1              (dtcm_ls1),
      .dma              (dtcm_dma),
      .host             (dtcm_host),
      .cfg              (arb_cfg),
      .urgent           (arb_urgent),
      .wait_cycles      (arb_wait),
      .ecc_rb           (ecc_rb),
      .mpu_lock         (mpu_lock),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_pending      (ecc_pending)
  );

  // --------------------------------------------------------------------------
  // DMA engine
  // --------------------------------------------------------------------------
  cas_dma #(
      .BUILD_M(BUILD_M),
      .ROW_W  (ROW_W)
  ) u_dma (
      .clk     (clk),
      .rst     (rst),
      .dma_rb  (dma_rb),
      .dtcm    (dtcm_dma),
      .mpu     (mpu_dma),
      .sysbus  (dma_sys),
      .mpu_lock(mpu_lock),
      .pending (dma_pending),
      .done    (dma_done),
      .err     (dma_err)
  );

  // --------------------------------------------------------------------------
  // Cache refills beside the DMA on the system bus
  // --------------------------------------------------------------------------
  cas_sysbus_merge u_merge (
      .clk   (clk),
      .rst   (rst),
      .dma   (dma_sys),
      .refill(refill_bus),
      .sys   (sys_bus)
  );

  // --------------------------------------------------------------------------
  // MPU, privilege, traps and interrupts
  // --------------------------------------------------------------------------
  cas_sync #(
      .WIDTH(IRQ_EXT)
  ) u_irq_sync (
      .clk(clk),
      .rst(rst),
      .d  (irq),
      .q  (irq_sync)
  );

  cas_mpu u_mpu (
      .clk         (clk),
      .rst         (rst),
      .core_rst    (core_rst),
      .mpu_rb      (mpu_rb),
      .fetch       (mpu_fetch),
      .ls0         (mpu_ls0),
      .ls1         (mpu_ls1),
      .dma         (mpu_dma),
      .host        (mpu_host),
      .trap_req    (trap_req),
      .trap_sts    (trap_sts),
      .irq         (irq_sync),
      .dma_done    (dma_done),
      .dma_err     (dma_err),
      .doorbell    (doorbell),
      .ecc_irq     (ecc_pending),
      .ls_pending  (ls_pending),
      .host_pending(host_pending),
      .dma_pending (dma_pending || refill_bus.pending),
      .mpu_lock    (mpu_lock),
      .mpu_changed (mpu_changed),
      .fault       (mpu_fault),
      .fault_addr  (mpu_fault_addr),
      .fault_synd  (mpu_fault_synd)
  );

  assign run_sts.halted     = core_halted;
  assign run_sts.halt_cause = halt_cause;
  assign run_sts.fault      = mpu_fault;
  assign run_sts.pc         = halt_pc;
  assign run_sts.fault_addr = mpu_fault_addr;
  assign run_sts.fault_synd = mpu_fault_synd;

  // --------------------------------------------------------------------------
  // Host port, register bus, system and debug registers
  // --------------------------------------------------------------------------
  cas_sys #(
      .BUILD_M(BUILD_M)
  ) u_sys (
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
      .core_rb      (core_rb),
      .loop_rb      (loop_rb),
      .mpu_rb       (mpu_rb),
      .dma_rb       (dma_rb),
      .ecc_rb       (ecc_rb),
      .dtcm_host    (dtcm_host),
      .itcm_host    (itcm_host),
      .mpu_host     (mpu_host),
      .mpu_lock     (mpu_lock),
      .arb_cfg      (arb_cfg),
      .host_domain  (host_domain),
      .host_pending (host_pending),
      .core_rst     (core_rst),
      .run_ctl      (run_ctl),
      .run_sts      (run_sts),
      .dbg_reg      (dbg_reg),
      .dbg_rdata    (dbg_rdata),
      .dma_done     (dma_done),
      .dma_err      (dma_err),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .icache_ctl   (icache_ctl),
      .icache_sts   (icache_sts),
      .doorbell     (doorbell),
      .host_irq     (host_irq),
      .halted       (halted),
      .fault        (fault),
      .fault_addr   (fault_addr),
      .fault_synd   (fault_synd)
  );

endmodule

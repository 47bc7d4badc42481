// ============================================================================
// cas_sys_regs.sv : SYS page registers and host interrupt
// ============================================================================
module cas_sys_regs
  import cas_pkg::*;
(
    input logic               clk,
    input logic               rst,
          cas_regbus_if.slave rb,

    // Core status
    input logic                     status_halted,
    input logic                     status_fault,
    input halt_cause_e              status_cause,
    input logic                     core_in_reset,
    input logic        [ADDR_W-1:0] core_fault_addr,
    input logic        [      31:0] core_fault_synd,

    // Other sources
    input logic       mpu_lock,
    input logic [3:0] dma_done,
    input logic [3:0] dma_err,
    input logic       ecc_corrected,
    input logic       ecc_uncorrectable,

    // Settings
    output logic                    core_reset,
    output logic     [  ADDR_W-1:0] start_pc,
    output logic     [DOMAIN_W-1:0] host_domain,
    output arb_cfg_t                arb_cfg,

    // Instruction cache
    output icache_ctl_t icache_ctl,
    input  icache_sts_t icache_sts,

    // Core doorbell, host interrupt and fault record
    output logic              doorbell,
    output logic              host_irq,
    output logic [ADDR_W-1:0] fault_addr,
    output logic [      31:0] fault_synd
);

  localparam int HIRQ_W = 14;
  localparam int HIRQ_FAULT = 0;
  localparam int HIRQ_DOORBELL = 1;
  localparam int HIRQ_HALTED = 2;
  localparam int HIRQ_ECC_CORRECTED = 12;
  localparam int HIRQ_ECC_UNCORRECTABLE = 13;
  localparam logic [HIRQ_W-1:0] HIRQ_MASK = 14'h3FF7;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  logic [               11:0] offset;
  logic [$clog2(NUM_REQ)-1:0] requester;
  logic                       known;
  logic                       read_only;
  logic                       locked;
  logic                       write;

  assign offset    = rb.addr[11:0];
  assign requester = offset[3:2];

  always_comb begin
    known     = 1'b1;
    read_only = 1'b0;
    case (offset)
      SYS_ID, SYS_STATUS, SYS_FAULT_ADDR, SYS_FAULT_SYND: read_only = 1'b1;
      SYS_CTRL, SYS_START_PC, SYS_HIRQ_STATUS, SYS_HIRQ_ENABLE, SYS_DOORBELL_H,
          SYS_DOORBELL_C, SYS_HOST_DOMAIN, SYS_ICACHE_CTRL, SYS_ICACHE_INV, SYS_ICACHE_INV_ADDR,
          SYS_ICACHE_HITS, SYS_ICACHE_MISSES:
      ;
      default:
      known = (offset[11:4] == SYS_ARB_WEIGHT[11:4]) || (offset[11:4] == SYS_ARB_BOUND[11:4]);
    endcase
  end

  assign locked   = mpu_lock && rb.host && offset == SYS_HOST_DOMAIN;
  assign rb.ready = 1'b1;

  // Only the arbiter promises a cycle to the core, never a page
  assign rb.promise = 1'b0;
  assign rb.err   = !known || (rb.we && (read_only || locked)) || (!rb.priv && !rb.host);
  assign write    = rb.req && rb.we && rb.ready && rb.commit && !rb.err;

  // --------------------------------------------------------------------------
  // Control and settings
  // --------------------------------------------------------------------------
  logic [HIRQ_W-1:0] hirq_status;
  logic [HIRQ_W-1:0] hirq_enable;

  always_ff @(posedge clk) begin
    if (rst) begin
      core_reset  <= 1'b0;
      start_pc    <= ITCM_BASE;
      host_domain <= '0;
      hirq_enable <= '0;
      for (int r = 0; r < NUM_REQ; r++) begin
        arb_cfg.weight[r] <= ARB_WEIGHT_W'(1);
        arb_cfg.bound[r]  <= ARB_BOUND_W'(ARB_BOUND_RST);
      end
    end else if (write) begin
      case (offset)
        SYS_CTRL:        core_reset <= rb.wdata[0];
        SYS_START_PC:    start_pc <= {rb.wdata[ADDR_W-1:2], 2'b00};
        SYS_HOST_DOMAIN: host_domain <= rb.wdata[DOMAIN_W-1:0];
        SYS_HIRQ_ENABLE: hirq_enable <= rb.wdata[HIRQ_W-1:0] & HIRQ_MASK;
        default: begin
          if (offset[11:4] == SYS_ARB_WEIGHT[11:4]) begin
            arb_cfg.weight[requester] <= (rb.wdata[ARB_WEIGHT_W-1:0] == '0) ?
                ARB_WEIGHT_W'(1) : rb.wdata[ARB_WEIGHT_W-1:0];
          end
          if (offset[11:4] == SYS_ARB_BOUND[11:4]) begin
            arb_cfg.bound[requester] <= (rb.wdata[ARB_BOUND_W-1:0] < ARB_BOUND_W'(ARB_BOUND_MIN)) ?
                ARB_BOUND_W'(ARB_BOUND_MIN) : rb.wdata[ARB_BOUND_W-1:0];
          end
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Instruction cache controls
  // --------------------------------------------------------------------------
  // Every write to ICACHE_CTRL drops queued and buffered code, whatever it
  // writes, and the pulses take effect in the cache one cycle later.
  logic icache_enable;

  always_ff @(posedge clk) begin
    if (rst) begin
      icache_enable <= 1'b0;
    end else if (write && offset == SYS_ICACHE_CTRL) begin
      icache_enable <= rb.wdata[0];
    end
  end

  always_comb begin
    icache_ctl              = '0;
    icache_ctl.enable       = icache_enable;
    icache_ctl.write_ctrl   = write && offset == SYS_ICACHE_CTRL;
    icache_ctl.inv_all      = write && offset == SYS_ICACHE_INV && rb.wdata[0];
    icache_ctl.inv_line     = write && offset == SYS_ICACHE_INV_ADDR;
    icache_ctl.inv_addr     = rb.wdata;
    icache_ctl.clear_hits   = write && offset == SYS_ICACHE_HITS;
    icache_ctl.clear_misses = write && offset == SYS_ICACHE_MISSES;
  end

  // --------------------------------------------------------------------------
  // Host interrupt sources
  // --------------------------------------------------------------------------
  logic              halted_seen;
  logic              fault_seen;
  logic              fault_event;
  logic [HIRQ_W-1:0] hirq_set;
  logic [HIRQ_W-1:0] hirq_clear;

  assign fault_event = status_fault && !fault_seen;

  always_comb begin
    hirq_set                         = '0;
    hirq_set[HIRQ_FAULT]             = fault_event;
    hirq_set[HIRQ_DOORBELL]          = write && offset == SYS_DOORBELL_H && rb.wdata[0];
    hirq_set[HIRQ_HALTED]            = status_halted && !halted_seen && !core_in_reset;
    hirq_set[7:4]                    = dma_done;
    hirq_set[11:8]                   = dma_err;
    hirq_set[HIRQ_ECC_CORRECTED]     = ecc_corrected;
    hirq_set[HIRQ_ECC_UNCORRECTABLE] = ecc_uncorrectable;
  end

  assign hirq_clear = (write && offset == SYS_HIRQ_STATUS) ? rb.wdata[HIRQ_W-1:0] : '0;

  // A block reset leaves the core halted, so the halted edge starts as seen
  always_ff @(posedge clk) begin
    if (rst) begin
      hirq_status <= '0;
      halted_seen <= 1'b1;
      fault_seen  <= 1'b0;
    end else begin
      hirq_status <= ((hirq_status & ~hirq_clear) | hirq_set) & HIRQ_MASK;
      halted_seen <= status_halted;
      fault_seen  <= status_fault;
    end
  end

  assign host_irq = |(hirq_status & hirq_enable);

  // The core interrupt controller latches the pulse at the edge of the write
  assign doorbell = write && offset == SYS_DOORBELL_C && rb.wdata[0];

  // --------------------------------------------------------------------------
  // Double fault record
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      fault_addr <= '0;
      fault_synd <= '0;
    end else if (fault_event) begin
      fault_addr <= core_fault_addr;
      fault_synd <= core_fault_synd;
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  always_comb begin
    rb.rdata = '0;
    case (offset)
      SYS_ID: rb.rdata = SYS_ID_VALUE;
      SYS_CTRL: rb.rdata[0] = core_reset;
      SYS_STATUS:
      rb.rdata = {26'd0, status_cause, 1'b0, core_in_reset, status_fault, status_halted};
      SYS_START_PC: rb.rdata = start_pc;
      SYS_HIRQ_STATUS: rb.rdata[HIRQ_W-1:0] = hirq_status;
      SYS_HIRQ_ENABLE: rb.rdata[HIRQ_W-1:0] = hirq_enable;
      SYS_FAULT_ADDR: rb.rdata = fault_addr;
      SYS_FAULT_SYND: rb.rdata = fault_synd;
      SYS_HOST_DOMAIN: rb.rdata[DOMAIN_W-1:0] = host_domain;
      SYS_ICACHE_CTRL: rb.rdata[0] = icache_enable;
      SYS_ICACHE_HITS: rb.rdata = icache_sts.hits;
      SYS_ICACHE_MISSES: rb.rdata = icache_sts.misses;
      default: begin
        if (offset[11:4] == SYS_ARB_WEIGHT[11:4]) begin
          rb.rdata[ARB_WEIGHT_W-1:0] = arb_cfg.weight[requester];
        end
        if (offset[11:4] == SYS_ARB_BOUND[11:4]) begin
          rb.rdata[ARB_BOUND_W-1:0] = arb_cfg.bound[requester];
        end
      end
    endcase
  end

endmodule

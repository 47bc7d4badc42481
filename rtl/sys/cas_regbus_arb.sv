// ============================================================================
// cas_regbus_arb.sv : control register bus arbiter and page decode
// ============================================================================
module cas_regbus_arb
  import cas_pkg::*;
(
    input logic clk,
    input logic rst,

    // Masters
    cas_regbus_if.slave core_rb,
    cas_regbus_if.slave host_rb,

    // Page slaves
    cas_regbus_if.master sys_rb,
    cas_regbus_if.master dbg_rb,
    cas_regbus_if.master loop_rb,
    cas_regbus_if.master mpu_rb,
    cas_regbus_if.master dma_rb,
    cas_regbus_if.master ecc_rb,

    // MPU update ordering against checked host accesses
    input  logic host_mem_pending,
    output logic mpu_drain
);

  localparam int STARVE_W = 3;
  localparam int STARVE_LIMIT = 4;

  typedef enum logic [2:0] {
    SLAVE_NONE = 3'd0,
    SLAVE_SYS  = 3'd1,
    SLAVE_DBG  = 3'd2,
    SLAVE_LOOP = 3'd3,
    SLAVE_MPU  = 3'd4,
    SLAVE_DMA  = 3'd5,
    SLAVE_ECC  = 3'd6
  } slave_e;

  // --------------------------------------------------------------------------
  // Core first, host after a bounded wait
  // --------------------------------------------------------------------------
  // A core write that is answered ready without error is promised the next
  // cycle as well, in which it may commit. The promise flop is driven to the
  // core, whose EX2 hold is formed from it, so the hold never waits on this
  // bus. No promise is made in the cycle that hands the next one to the host,
  // and the host turn is set only then or with a grant, so the host never
  // takes a promised cycle.
  logic                host_grant;
  logic                core_grant;
  logic                host_turn;
  logic [STARVE_W-1:0] starve_count;
  logic                host_waiting;
  logic                host_done;
  logic                host_due;
  logic                core_promise_q;
  logic                core_withhold;
  logic                core_accept;

  assign host_grant   = host_rb.req && (!core_rb.req || host_turn);
  assign core_grant   = core_rb.req && !host_grant;
  assign host_waiting = host_rb.req && !host_grant;
  assign host_due     = host_waiting && starve_count == STARVE_W'(STARVE_LIMIT - 1);

  always_ff @(posedge clk) begin
    if (rst) begin
      host_turn    <= 1'b0;
      starve_count <= '0;
    end else begin
      if (host_done) begin
        host_turn <= 1'b0;
      end else if (host_grant || host_due) begin
        host_turn <= 1'b1;
      end

      if (host_waiting) begin
        starve_count <= starve_count + 1'b1;
      end else begin
        starve_count <= '0;
      end
    end
  end

  assign core_withhold = host_due && core_rb.we && !core_promise_q;
  assign core_accept   = core_rb.ready && !core_rb.err && core_rb.we && !core_promise_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      core_promise_q <= 1'b0;
    end else begin
      core_promise_q <= core_accept;
    end
  end

  // --------------------------------------------------------------------------
  // Selected access
  // --------------------------------------------------------------------------
  logic                 sel_req;
  logic                 sel_we;
  logic [RB_ADDR_W-1:0] sel_addr;
  logic [         31:0] sel_wdata;
  logic                 sel_priv;
  logic                 sel_host;
  logic                 sel_commit;

  assign sel_req    = host_grant || core_grant;
  assign sel_we     = host_grant ? host_rb.we : core_rb.we;
  assign sel_addr   = host_grant ? host_rb.addr : core_rb.addr;
  assign sel_wdata  = host_grant ? host_rb.wdata : core_rb.wdata;
  assign sel_priv   = host_grant ? host_rb.priv : core_rb.priv;
  assign sel_host   = host_grant ? host_rb.host : core_rb.host;
  assign sel_commit = host_grant ? host_rb.commit : core_rb.commit;

  // --------------------------------------------------------------------------
  // Page decode and refusals
  // --------------------------------------------------------------------------
  logic   [3:0] page;
  slave_e       slave;
  logic         supervisor_page;
  logic         refuse;
  logic         sync_write;
  logic         hold;
  logic         pass;

  logic         ecc_offset;

  assign page = sel_addr[RB_ADDR_W-1-:4];

  // The DTCM error registers hold offsets 0x080 to 0x0FF of the SYS page
  assign ecc_offset = sel_addr[11:7] == 5'b00001;

  always_comb begin
    case (page)
      PAGE_SYS:                      slave = ecc_offset ? SLAVE_ECC : SLAVE_SYS;
      PAGE_DBG:                      slave = SLAVE_DBG;
      PAGE_LOOP:                     slave = SLAVE_LOOP;
      PAGE_MPU, PAGE_TRAP, PAGE_IRQ: slave = SLAVE_MPU;
      PAGE_DMA:                      slave = SLAVE_DMA;
      default:                       slave = SLAVE_NONE;
    endcase
  end

  assign supervisor_page = (slave == SLAVE_SYS) || (slave == SLAVE_ECC) || (slave == SLAVE_MPU) || (slave == SLAVE_DMA);
  assign refuse          = (slave == SLAVE_NONE) || (slave == SLAVE_DBG && !sel_host) ||
      (supervisor_page && !sel_priv && !sel_host);

  // MPU settings and the host domain change only once no checked host access waits
  assign sync_write = sel_we && ((page == PAGE_MPU) ||
                                 (page == PAGE_SYS && sel_addr[11:0] == SYS_HOST_DOMAIN));
  assign mpu_drain = sel_req && sync_write && !refuse;
  assign hold = mpu_drain && host_mem_pending;
  assign pass = sel_req && !refuse && !hold;

  // The DMA starts no new access while drain is high. Drain is registered to
  // keep the DMA's picks off the EX2 decode, so a core MPU page write gets
  // ready only from its second cycle on the bus, once the DMA has stopped.
  logic dma_drain;
  logic drain_q;
  logic drain_wait;

  assign dma_drain  = sel_req && sel_we && page == PAGE_MPU && !refuse;
  assign drain_wait = core_grant && dma_drain && !drain_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      drain_q <= 1'b0;
    end else begin
      drain_q <= dma_drain;
    end
  end

  // --------------------------------------------------------------------------
  // Slave requests
  // --------------------------------------------------------------------------
  assign sys_rb.req = pass && slave == SLAVE_SYS;
  assign dbg_rb.req = pass && slave == SLAVE_DBG;
  assign loop_rb.req = pass && slave == SLAVE_LOOP;
  assign mpu_rb.req = pass && slave == SLAVE_MPU;
  assign dma_rb.req = pass && slave == SLAVE_DMA;
  assign ecc_rb.req = pass && slave == SLAVE_ECC;

  assign sys_rb.we = sel_we;
  assign sys_rb.addr = sel_addr;
  assign sys_rb.wdata = sel_wdata;
  assign sys_rb.priv = sel_priv;
  assign sys_rb.host = sel_host;
  assign sys_rb.commit = sel_commit;
  assign sys_rb.drain = drain_q;

  assign dbg_rb.we = sel_we;
  assign dbg_rb.addr = sel_addr;
  assign dbg_rb.wdata = sel_wdata;
  assign dbg_rb.priv = sel_priv;
  assign dbg_rb.host = sel_host;
  assign dbg_rb.commit = sel_commit;
  assign dbg_rb.drain = drain_q;

  assign loop_rb.we = sel_we;
  assign loop_rb.addr = sel_addr;
  assign loop_rb.wdata = sel_wdata;
  assign loop_rb.priv = sel_priv;
  assign loop_rb.host = sel_host;
  assign loop_rb.commit = sel_commit;
  assign loop_rb.drain = drain_q;

  assign mpu_rb.we = sel_we;
  assign mpu_rb.addr = sel_addr;
  assign mpu_rb.wdata = sel_wdata;
  assign mpu_rb.priv = sel_priv;
  assign mpu_rb.host = sel_host;
  assign mpu_rb.commit = sel_commit;
  assign mpu_rb.drain = drain_q;

  assign dma_rb.we = sel_we;
  assign dma_rb.addr = sel_addr;
  assign dma_rb.wdata = sel_wdata;
  assign dma_rb.priv = sel_priv;
  assign dma_rb.host = sel_host;
  assign dma_rb.commit = sel_commit;
  assign dma_rb.drain = drain_q;

  assign ecc_rb.we = sel_we;
  assign ecc_rb.addr = sel_addr;
  assign ecc_rb.wdata = sel_wdata;
  assign ecc_rb.priv = sel_priv;
  assign ecc_rb.host = sel_host;
  assign ecc_rb.commit = sel_commit;
  assign ecc_rb.drain = drain_q;

  // --------------------------------------------------------------------------
  // Return path
  // --------------------------------------------------------------------------
  logic        slave_ready;
  logic        slave_err;
  logic [31:0] slave_rdata;
  logic        sel_ready;
  logic        sel_err;
  logic [31:0] sel_rdata;

  always_comb begin
    case (slave)
      SLAVE_SYS: begin
        slave_ready = sys_rb.ready;
        slave_err   = sys_rb.err;
        slave_rdata = sys_rb.rdata;
      end
      SLAVE_DBG: begin
        slave_ready = dbg_rb.ready;
        slave_err   = dbg_rb.err;
        slave_rdata = dbg_rb.rdata;
      end
      SLAVE_LOOP: begin
        slave_ready = loop_rb.ready;
        slave_err   = loop_rb.err;
        slave_rdata = loop_rb.rdata;
      end
      SLAVE_MPU: begin
        slave_ready = mpu_rb.ready;
        slave_err   = mpu_rb.err;
        slave_rdata = mpu_rb.rdata;
      end
      SLAVE_DMA: begin
        slave_ready = dma_rb.ready;
        slave_err   = dma_rb.err;
        slave_rdata = dma_rb.rdata;
      end
      SLAVE_ECC: begin
        slave_ready = ecc_rb.ready;
        slave_err   = ecc_rb.err;
        slave_rdata = ecc_rb.rdata;
      end
      default: begin
        slave_ready = 1'b1;
        slave_err   = 1'b1;
        slave_rdata = '0;
      end
    endcase
  end

  assign sel_ready = refuse || (!hold && slave_ready);
  assign sel_err = refuse || slave_err;
  assign sel_rdata = (refuse || slave_err) ? '0 : slave_rdata;

  assign core_rb.ready = core_grant && sel_ready && !core_withhold && !drain_wait;
  assign core_rb.err = core_grant && sel_err;
  assign core_rb.rdata = sel_rdata;
  assign core_rb.promise = core_promise_q;

  assign host_rb.ready = host_grant && sel_ready;
  assign host_rb.err = host_grant && sel_err;
  assign host_rb.rdata = sel_rdata;
  assign host_rb.promise = 1'b0;

  assign host_done = host_rb.ready;

endmodule

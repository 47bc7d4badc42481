// ============================================================================
// tb_irq.sv : interrupt controller bench through the MPU slave
// ============================================================================
module tb_irq;
  import cas_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int LEVELS = 16;
  localparam logic [15:0] IRQ_PAGE = 16'h6000;
  localparam logic [15:0] TRAP_PAGE = 16'h5000;
  localparam logic [15:0] MPU_PAGE = 16'h4000;

  logic clk;
  logic rst;
  logic core_rst;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
  cas_regbus_if mpu_rb ();
  cas_mpu_if lookup[5] ();
  trap_req_t               trap_req;
  trap_sts_t               trap_sts;
  logic      [IRQ_EXT-1:0] ext;
  logic                    ecc;
  logic      [        3:0] dma_done;
  logic      [        3:0] dma_err;
  logic                    doorbell;
  logic                    mpu_lock;
  logic                    mpu_changed;
  logic                    fault;
  logic      [       31:0] fault_addr;
  logic      [       31:0] fault_synd;

  cas_mpu u_dut (
      .clk         (clk),
      .rst         (rst),
      .core_rst    (core_rst),
      .mpu_rb      (mpu_rb),
      .fetch       (lookup[0]),
      .ls0         (lookup[1]),
      .ls1         (lookup[2]),
      .dma         (lookup[3]),
      .host        (lookup[4]),
      .trap_req    (trap_req),
      .trap_sts    (trap_sts),
      .irq         (ext),
      .dma_done    (dma_done),
      .dma_err     (dma_err),
      .doorbell    (doorbell),
      .ecc_irq     (ecc),
      .ls_pending  (1'b0),
      .host_pending(1'b0),
      .dma_pending (1'b0),
      .mpu_lock    (mpu_lock),
      .mpu_changed (mpu_changed),
      .fault       (fault),
      .fault_addr  (fault_addr),
      .fault_synd  (fault_synd)
  );

  for (genvar port = 0; port < 5; port++) begin : g_idle
    assign lookup[port].valid      = 1'b0;
    assign lookup[port].addr_first = '0;
    assign lookup[port].addr_last  = '0;
    assign lookup[port].access     = MPU_READ;
    assign lookup[port].priv       = 1'b0;
    assign lookup[port].domain     = '0;
  end

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int cycles_total = 20000;
  int p_access = 40;
  int p_ext = 3;
  int p_event = 4;
  int p_take = 50;
  int p_rett = 6;
  int p_core_reset = 0;

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // --------------------------------------------------------------------------
  // Reference model: latched sources, settings and an ordered stack
  // --------------------------------------------------------------------------
  logic [IRQ_ECC-1:IRQ_EXT] m_latched;
  logic [      IRQ_SOURCES-1:0] m_enable;
  logic [                  3:0] m_prio      [IRQ_SOURCES];
  logic [                  3:0] m_level;
  logic [                  3:0] m_saved     [          $];
  bit                           m_cause_int;
  bit                           m_lock;
  bit                           exp_valid;
  logic [        IRQ_SRC_W-1:0] exp_source;
  bit                           quiet;

  int                           errors;
  int                           entries;
  int                           returns;
  int                           reads;
  int                           refusals;
  int                           max_depth;

  function automatic void model_reset(bit block);
    m_latched = '0;
    m_enable  = '0;
    foreach (m_prio[s]) m_prio[s] = '0;
    m_level = '0;
    m_saved.delete();
    m_cause_int = 1'b0;
    if (block) m_lock = 1'b0;
    exp_valid = 1'b0;
    quiet     = 1'b0;
  endfunction

  function automatic logic [31:0] m_active();
    logic [31:0] bits;
    bits = '0;
    if (m_level != 0) bits[m_level] = 1'b1;
    foreach (m_saved[k]) if (m_saved[k] != 0) bits[m_saved[k]] = 1'b1;
    return bits;
  endfunction

  function automatic bit m_known(logic [11:0] offset);
    return offset[1:0] == 0 && offset <= 12'h01C;
  endfunction

  function automatic logic [31:0] m_read(logic [11:0] offset);
    logic [31:0] value;
    value = '0;
    case (offset)
      12'h000: value = {6'd0, ecc, m_latched, ext};
      12'h004: value = {6'd0, m_enable};
      12'h008: value = {20'd0, 4'(m_saved.size()), 4'd0, m_level};
      12'h00C: value = m_active();
      default: begin
        for (int k = 0; k < 8; k++) begin
          int s;
          s = 8 * int'(offset[3:2]) + k;
          if (s < IRQ_SOURCES) value[4*k+:4] = m_prio[s];
        end
      end
    endcase
    return value;
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR %s", $time, text);
  endtask

  // --------------------------------------------------------------------------
  // Stimulus, driven after each falling edge
  // --------------------------------------------------------------------------
  bit allow_take;

  task automatic drive_cycle();
    mpu_rb.req    = 1'b0;
    mpu_rb.we     = 1'b0;
    mpu_rb.addr   = '0;
    mpu_rb.wdata  = '0;
    mpu_rb.priv   = 1'b0;
    mpu_rb.host   = 1'b0;
    mpu_rb.commit = 1'b0;
    trap_req      = '0;
    dma_done      = '0;
    dma_err       = '0;
    doorbell      = 1'b0;

    for (int n = 0; n < IRQ_EXT; n++) if (chance(p_ext)) ext[n] = !ext[n];
    if (chance(p_ext)) ecc = !ecc;
    if (chance(p_event)) dma_done[$urandom_range(3, 0)] = 1'b1;
    if (chance(p_event)) dma_err[$urandom_range(3, 0)] = 1'b1;
    if (chance(p_event)) doorbell = 1'b1;

    // Entry as the commit unit takes it, or a return
    if (allow_take && trap_sts.irq_valid && trap_sts.ie && chance(p_take)) begin
      trap_req.trap       = 1'b1;
      trap_req.intr       = 1'b1;
      trap_req.irq_source = trap_sts.irq_source;
      trap_req.epc        = 32'h0004_0100;
      trap_req.tval       = 32'h0004_0100;
    end else if (chance(p_rett) && !(m_cause_int && m_saved.size() == 0)) begin
      trap_req.rett = 1'b1;
    end

    // One register access
    if (chance(p_access)) begin
      int pick;
      pick = $urandom_range(99, 0);
      mpu_rb.req = 1'b1;
      mpu_rb.we = chance(60);
      mpu_rb.host = chance(30);
      mpu_rb.priv = !mpu_rb.host && !chance(5);
      mpu_rb.commit = mpu_rb.host || !chance(10);
      mpu_rb.wdata = $urandom();
      if (pick < 8) begin
        // IE on, so that entries go on, and sometimes CAUSE.INTERRUPT
        mpu_rb.host  = 1'b0;
        mpu_rb.priv  = 1'b1;
        mpu_rb.we    = 1'b1;
        mpu_rb.addr  = TRAP_PAGE | 16'(TRAP_STATUS);
        mpu_rb.wdata = 32'h0000_0005;
      end else if (pick < 12) begin
        mpu_rb.addr  = TRAP_PAGE | 16'(TRAP_CAUSE);
        mpu_rb.wdata = {chance(50), 26'd0, 5'($urandom_range(24, 0))};
      end else if (pick < 13 && !m_lock && chance(20)) begin
        mpu_rb.addr  = MPU_PAGE | 16'(MPU_CTRL);
        mpu_rb.we    = 1'b1;
        mpu_rb.wdata = 32'h0000_0002;
      end else if (pick < 16) begin
        mpu_rb.addr = IRQ_PAGE | 16'($urandom_range(4095, 0));
      end else begin
        mpu_rb.addr = IRQ_PAGE | 16'(4 * $urandom_range(8, 0));
        // Enables and low priorities are kept sparse so that levels build up
        if (mpu_rb.addr[11:0] == IRQ_ENABLE) mpu_rb.wdata &= $urandom();
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Checks and model update at each rising edge
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst || core_rst) begin
      model_reset(rst);
    end else begin
      bit          page_write;
      bit          entry;
      bit          pop;
      bit          offered;
      logic [ 3:0] best;
      logic [11:0] offset;
      bit          model_err;
      logic [ 3:0] entry_prio;

      // Offer of this cycle against the expectation of the last edge
      if (trap_sts.irq_valid !== exp_valid) begin
        fail($sformatf("irq_valid %b, model %b", trap_sts.irq_valid, exp_valid));
        if (errors == 1)
          $display(
              "DBG level %0d/%0d active %h/%h enable %h/%h pend %h/%h src %0d quiet %b",
              u_dut.u_irq.level_q,
              m_level,
              u_dut.u_irq.active_q,
              m_active(),
              u_dut.u_irq.enable_q,
              m_enable,
              u_dut.u_irq.pending,
              {
                ecc, m_latched, ext
              },
              exp_source,
              u_dut.u_irq.quiet_q
          );
      end else if (exp_valid && trap_sts.irq_source !== exp_source)
        fail($sformatf("irq_source %0d, model %0d", trap_sts.irq_source, exp_source));
      if (trap_sts.nest_empty !== (m_saved.size() == 0))
        fail($sformatf("nest_empty %b with %0d saved levels", trap_sts.nest_empty, m_saved.size()));

      // Register access
      offset     = mpu_rb.addr[11:0];
      page_write = 1'b0;
      if (mpu_rb.req && mpu_rb.addr[15:12] == IRQ_PAGE[15:12]) begin
        model_err = !m_known(offset) || (!mpu_rb.host && !mpu_rb.priv) ||
            (mpu_rb.we && (offset == IRQ_LEVEL || offset == IRQ_ACTIVE)) ||
            (mpu_rb.we && mpu_rb.host && m_lock);
        if (!mpu_rb.ready) fail("IRQ page access not ready");
        if (mpu_rb.err !== model_err)
          fail($sformatf(
               "IRQ page %s at %h err %b, model %b",
               mpu_rb.we ? "write" : "read",
               offset,
               mpu_rb.err,
               model_err
               ));
        if (model_err) refusals++;
        if (!mpu_rb.we && !model_err) begin
          reads++;
          if (mpu_rb.rdata !== m_read(offset))
            fail($sformatf(
                 "IRQ page read at %h = %h, model %h", offset, mpu_rb.rdata, m_read(offset)));
        end
        page_write = mpu_rb.we && mpu_rb.commit && !model_err;
      end

      // Next offer from the state of this cycle
      offered = 1'b0;
      best    = '0;
      for (int s = 0; s < IRQ_SOURCES; s++) begin
        bit pending;
        pending = (s < IRQ_EXT) ? ext[s] : ((s == IRQ_ECC) ? ecc : m_latched[s]);
        if (pending && m_enable[s] && m_prio[s] > m_level && (!offered || m_prio[s] > best)) begin
          offered    = 1'b1;
          best       = m_prio[s];
          exp_source = IRQ_SRC_W'(s);
        end
      end

      // State changes of this cycle. An entry takes the priority it was
      // selected with, from before a page write made in the same cycle.
      entry = trap_req.trap && trap_req.intr;
      entry_prio = m_prio[trap_req.irq_source];
      if (page_write) begin
        case (offset)
          IRQ_PENDING: m_latched &= ~mpu_rb.wdata[IRQ_ECC-1:IRQ_EXT];
          IRQ_ENABLE:  m_enable = mpu_rb.wdata[IRQ_SOURCES-1:0];
          default: begin
            for (int k = 0; k < 8; k++) begin
              int s;
              s = 8 * int'(offset[3:2]) + k;
              if (s < IRQ_SOURCES) m_prio[s] = mpu_rb.wdata[4*k+:4];
            end
          end
        endcase
      end
      m_latched |= {doorbell, dma_err, dma_done};

      // A return pops on CAUSE.INTERRUPT from before a write in the same cycle
      pop = trap_req.rett && m_cause_int && m_saved.size() > 0;
      if (mpu_rb.req && mpu_rb.we && mpu_rb.commit && !mpu_rb.err) begin
        if (mpu_rb.addr == (TRAP_PAGE | 16'(TRAP_CAUSE))) m_cause_int = mpu_rb.wdata[31];
        if (mpu_rb.addr == (MPU_PAGE | 16'(MPU_CTRL)) && mpu_rb.wdata[1]) m_lock = 1'b1;
      end

      if ($test$plusargs("verbose") && (entry || trap_req.rett))
        $display(
            "[%0t] %s src %0d model level %0d depth %0d dut level %0d sel_prio %0d cause_int %b/%b prio %0d/%0d",
            $time,
            entry ? "entry" : "rett",
            trap_req.irq_source,
            m_level,
            m_saved.size(),
            u_dut.u_irq.level_q,
            u_dut.u_irq.sel_prio_q,
            m_cause_int,
            u_dut.cause_int_d,
            m_prio[trap_req.irq_source],
            u_dut.u_irq.prio_q[trap_req.irq_source]
        );
      if (entry) begin
        entries++;
        if (!trap_sts.irq_valid) fail("bench entry without an offer");
        m_saved.push_back(m_level);
        m_level     = entry_prio;
        m_cause_int = 1'b1;
        if (m_saved.size() > max_depth) max_depth = m_saved.size();
      end else if (pop) begin
        returns++;
        m_level = m_saved.pop_back();
      end

      exp_valid = offered && !page_write && !entry;
    end
  end

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("cycles=%d", cycles_total));
    void'($value$plusargs("ext=%d", p_ext));
    void'($value$plusargs("event=%d", p_event));
    void'($value$plusargs("core_reset=%d", p_core_reset));
    errors     = 0;
    allow_take = 1'b0;
    rst        = 1'b1;
    core_rst   = 1'b1;
    ext        = '0;
    ecc        = 1'b0;
    model_reset(1'b1);
    @(negedge clk);
    drive_cycle();
    repeat (4) @(negedge clk);
    rst        = 1'b0;
    core_rst   = 1'b0;
    allow_take = 1'b1;

    for (int c = 0; c < cycles_total; c++) begin
      @(negedge clk);
      if (core_rst) begin
        core_rst = chance(60);
      end else if (chance(p_core_reset)) begin
        core_rst = 1'b1;
      end
      drive_cycle();
      if (core_rst) trap_req = '0;
    end

    @(negedge clk);
    $display("irq bench: %0d entries, %0d returns, %0d reads, %0d refusals, depth up to %0d",
             entries, returns, reads, refusals, max_depth);
    if (entries < 20) fail("fewer than 20 interrupt entries");
    if (returns < 10) fail("fewer than 10 returns");
    if (max_depth < 3) fail("priority stack never three deep");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule

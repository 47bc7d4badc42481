// ============================================================================
// tb_sys.sv : system unit bench, host port and register bus
// ============================================================================
module tb_sys #(
    parameter bit BUILD_M = 1'b1
);
  import cas_pkg::*;
  import sys_tb_pkg::*;

  localparam int ROW_W = BUILD_M ? DTCM_ROW_W_M : DTCM_ROW_W_N;
  localparam int unsigned DTCM_BYTES = BUILD_M ? DTCM_SIZE_M : DTCM_SIZE_N;

  localparam int WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst;

  // --------------------------------------------------------------------------
  // Buses and stand-ins
  // --------------------------------------------------------------------------
  sys_axi_if axi (.clk(clk));
  cas_regbus_if core_rb ();
  cas_regbus_if loop_rb ();
  cas_regbus_if mpu_rb ();
  cas_regbus_if dma_rb ();
  cas_regbus_if ecc_rb ();
  cas_dtcm_if #(.ROW_W(ROW_W)) dtcm_host ();
  cas_itcm_host_if itcm_host ();
  cas_mpu_if mpu_host ();

  logic                        mpu_lock;
  arb_cfg_t                    arb_cfg;
  logic         [DOMAIN_W-1:0] host_domain;
  logic                        host_pending;
  logic                        core_rst;
  run_ctl_t                    run_ctl;
  run_sts_t                    run_sts;
  dbg_reg_req_t                dbg_reg;
  logic         [        31:0] dbg_rdata;
  logic         [         3:0] dma_done;
  logic         [         3:0] dma_err;
  logic                        doorbell;
  logic                        host_irq;
  logic                        halted;
  logic                        fault;
  logic         [        31:0] fault_addr;
  logic         [        31:0] fault_synd;

  int unsigned                 dtcm_gnt_percent;
  int unsigned                 itcm_gnt_percent;
  int unsigned                 rb_ready_percent;
  logic         [        31:0] deny_first       [2];
  logic         [        31:0] deny_last        [2];
  logic                        deny_enable;
  int                          mpu_priv_errors;

  icache_ctl_t icache_ctl;

  cas_sys #(
      .BUILD_M(BUILD_M)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awid   (axi.awid),
      .s_axi_awaddr (axi.awaddr),
      .s_axi_awlen  (axi.awlen),
      .s_axi_awsize (axi.awsize),
      .s_axi_awburst(axi.awburst),
      .s_axi_awvalid(axi.awvalid),
      .s_axi_awready(axi.awready),
      .s_axi_wdata  (axi.wdata),
      .s_axi_wstrb  (axi.wstrb),
      .s_axi_wlast  (axi.wlast),
      .s_axi_wvalid (axi.wvalid),
      .s_axi_wready (axi.wready),
      .s_axi_bid    (axi.bid),
      .s_axi_bresp  (axi.bresp),
      .s_axi_bvalid (axi.bvalid),
      .s_axi_bready (axi.bready),
      .s_axi_arid   (axi.arid),
      .s_axi_araddr (axi.araddr),
      .s_axi_arlen  (axi.arlen),
      .s_axi_arsize (axi.arsize),
      .s_axi_arburst(axi.arburst),
      .s_axi_arvalid(axi.arvalid),
      .s_axi_arready(axi.arready),
      .s_axi_rid    (axi.rid),
      .s_axi_rdata  (axi.rdata),
      .s_axi_rresp  (axi.rresp),
      .s_axi_rlast  (axi.rlast),
      .s_axi_rvalid (axi.rvalid),
      .s_axi_rready (axi.rready),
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
      .ecc_corrected    (1'b0),
      .ecc_uncorrectable(1'b0),
      .icache_ctl       (icache_ctl),
      .icache_sts       ('0),
      .doorbell     (doorbell),
      .host_irq     (host_irq),
      .halted       (halted),
      .fault        (fault),
      .fault_addr   (fault_addr),
      .fault_synd   (fault_synd)
  );

  sys_dtcm_model #(
      .ROW_W(ROW_W)
  ) u_dtcm (
      .clk        (clk),
      .rst        (rst),
      .port       (dtcm_host),
      .gnt_percent(dtcm_gnt_percent)
  );

  sys_itcm_model u_itcm (
      .clk        (clk),
      .rst        (rst),
      .port       (itcm_host),
      .gnt_percent(itcm_gnt_percent)
  );

  sys_mpu_model u_mpu (
      .clk        (clk),
      .port       (mpu_host),
      .deny_first (deny_first),
      .deny_last  (deny_last),
      .deny_enable(deny_enable),
      .priv_errors(mpu_priv_errors)
  );

  sys_rb_slave_model #(
      .PAGE(PAGE_LOOP)
  ) u_loop (
      .clk          (clk),
      .rst          (rst),
      .port         (loop_rb),
      .ready_percent(rb_ready_percent)
  );

  sys_rb_slave_model #(
      .PAGE(PAGE_MPU)
  ) u_mpu_page (
      .clk          (clk),
      .rst          (rst),
      .port         (mpu_rb),
      .ready_percent(rb_ready_percent)
  );

  sys_rb_slave_model #(
      .PAGE    (PAGE_SYS),
      .RESERVED(1'b1)
  ) u_ecc_page (
      .clk          (clk),
      .rst          (rst),
      .port         (ecc_rb),
      .ready_percent(rb_ready_percent)
  );

  sys_rb_slave_model #(
      .PAGE    (PAGE_DMA),
      .RESERVED(1'b1)
  ) u_dma_page (
      .clk          (clk),
      .rst          (rst),
      .port         (dma_rb),
      .ready_percent(rb_ready_percent)
  );

  sys_core_master u_core (
      .clk (clk),
      .rst (rst),
      .port(core_rb)
  );

  // Debug register read data names the selected register
  assign dbg_rdata = {8'hDB, 5'd0, dbg_reg.cls, 3'd0, dbg_reg.idx, 6'd0, dbg_reg.word};

  // --------------------------------------------------------------------------
  // Clock, watchdog and monitors
  // --------------------------------------------------------------------------
  int unsigned  cycle;
  int unsigned  errors;
  int unsigned  halt_pulses;
  int unsigned  resume_pulses;
  int unsigned  step_pulses;
  int unsigned  set_pc_pulses;
  int unsigned  dbg_writes;
  dbg_reg_req_t last_dbg_write;
  int unsigned  host_wait;
  int unsigned  host_wait_max;
  int unsigned  ready_in_reset;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    if (!rst) begin
      if (run_ctl.halt_req) halt_pulses <= halt_pulses + 1;
      if (run_ctl.resume) resume_pulses <= resume_pulses + 1;
      if (run_ctl.step) step_pulses <= step_pulses + 1;
      if (run_ctl.set_pc) set_pc_pulses <= set_pc_pulses + 1;
      if (dbg_reg.req && dbg_reg.we) begin
        dbg_writes     <= dbg_writes + 1;
        last_dbg_write <= dbg_reg;
      end
    end
    if (rst && (axi.awready || axi.wready || axi.arready)) begin
      ready_in_reset <= ready_in_reset + 1;
    end
    if (!rst && u_dut.host_rb.req && !u_dut.u_regbus_arb.host_grant) begin
      host_wait <= host_wait + 1;
      if (host_wait + 1 > host_wait_max) host_wait_max <= host_wait + 1;
    end else begin
      host_wait <= 0;
    end
  end

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  axi_master master;
  sys_ref    model;

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic host_write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb,
                            output bit [1:0] resp);
    axi_burst b;
    bit [3:0] id;
    b       = new();
    b.we    = 1'b1;
    b.addr  = addr;
    b.len   = 0;
    b.size  = 3'd2;
    b.burst = INCR;
    b.id    = 4'($urandom);
    b.data.push_back(data);
    b.strb.push_back(strb);
    master.write(b, resp, id);
    check(id == b.id, $sformatf("bid %0d for awid %0d", id, b.id));
  endtask

  task automatic host_read(bit [31:0] addr, output bit [31:0] data, output bit [1:0] resp);
    axi_burst b;
    r_beat_t  beats[$];
    b       = new();
    b.we    = 1'b0;
    b.addr  = addr;
    b.len   = 0;
    b.size  = 3'd2;
    b.burst = INCR;
    b.id    = 4'($urandom);
    master.read(b, beats);
    data = beats[0].data;
    resp = beats[0].resp;
    check(beats[0].id == b.id && beats[0].last, "single read id or last");
  endtask

  task automatic expect_write(bit [31:0] addr, bit [31:0] data, bit [1:0] resp_expected,
                              string what, input bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    host_write(addr, data, strb, resp);
    check(resp == resp_expected, $sformatf(
          "%s: write %08h resp %0d, expected %0d", what, addr, resp, resp_expected));
  endtask

  task automatic expect_read(bit [31:0] addr, bit [31:0] data_expected, bit [1:0] resp_expected,
                             string what);
    bit [31:0] data;
    bit [ 1:0] resp;
    host_read(addr, data, resp);
    check(resp == resp_expected && (resp != OKAY || data == data_expected), $sformatf(
          "%s: read %08h got %08h/%0d, expected %08h/%0d",
          what,
          addr,
          data,
          resp,
          data_expected,
          resp_expected
          ));
  endtask

  function automatic bit [31:0] model_word(bit [31:0] addr);
    return {
      model.mem_byte(addr + 3),
      model.mem_byte(addr + 2),
      model.mem_byte(addr + 1),
      model.mem_byte(addr)
    };
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_block(int n);
    rst <= 1'b1;
    wait_cycles(n);
    rst <= 1'b0;
  endtask

  // Every DTCM and ITCM byte against the reference model
  task automatic compare_memories(int unsigned skip_first, int unsigned skip_last);
    int unsigned mismatches;
    mismatches = 0;
    for (int unsigned addr = 0; addr < DTCM_BYTES; addr++) begin
      if (addr >= skip_first && addr <= skip_last) continue;
      if (u_dtcm.peek(addr) != model.mem_byte(addr)) mismatches++;
    end
    for (int unsigned offset = 0; offset < 32'h1_0000; offset++) begin
      if (u_itcm.peek(offset) != model.mem_byte(HOST_ITCM_BASE + offset)) mismatches++;
    end
    check(mismatches == 0, $sformatf("%0d memory bytes differ from the model", mismatches));
  endtask

  // --------------------------------------------------------------------------
  // Random burst traffic against the reference model
  // --------------------------------------------------------------------------
  int unsigned read_resp_count [4];
  int unsigned write_resp_count[4];

  task automatic check_read(axi_burst b, r_beat_t beats[$]);
    bit [31:0] data[$];
    bit [3:0] mask[$];
    bit [1:0] resp[$];
    bit [31:0] lane_mask;
    model.read(b, data, mask, resp);
    for (int n = 0; n <= int'(b.len); n++) begin
      read_resp_count[resp[n]]++;
      lane_mask = {{8{mask[n][3]}}, {8{mask[n][2]}}, {8{mask[n][1]}}, {8{mask[n][0]}}};
      check(
          beats[n].resp == resp[n] && beats[n].id == b.id &&
            beats[n].last == (n == int'(b.len)) &&
            ((beats[n].data ^ data[n]) & lane_mask) == 0,
          $sformatf(
          "%s beat %0d: got %08h/%0d, expected %08h/%0d mask %h",
          b.describe(),
          n,
          beats[n].data,
          beats[n].resp,
          data[n],
          resp[n],
          mask[n]
          ));
    end
  endtask

  task automatic writer_thread(int bursts);
    axi_burst       b;
    axi_burst       back;
    r_beat_t        beats  [$];
    bit       [1:0] resp;
    bit       [3:0] id;
    int             solved;
    for (int i = 0; i < bursts; i++) begin
      b = new();
      b.read_area = 1'b0;
      b.pick_kind(1'b0);
      solved = b.randomize() with {we == 1'b1;};
      if (solved == 0) $fatal(1, "randomize failed");
      master.write(b, resp, id);
      write_resp_count[resp]++;
      check(resp == model.write(b) && id == b.id, $sformatf(
            "%s: bresp %0d bid %0d", b.describe(), resp, id));
      back = new();
      back.kind  = b.kind;
      back.we    = 1'b0;
      back.addr  = b.addr;
      back.len   = b.len;
      back.size  = b.size;
      back.burst = b.burst;
      back.id    = b.id + 1;
      master.read(back, beats);
      check_read(back, beats);
    end
  endtask

  task automatic reader_thread(int bursts);
    axi_burst b;
    r_beat_t  beats  [$];
    int       solved;
    for (int i = 0; i < bursts; i++) begin
      b = new();
      b.read_area = 1'b1;
      b.pick_kind(1'b1);
      solved = b.randomize() with {we == 1'b0;};
      if (solved == 0) $fatal(1, "randomize failed");
      master.read(b, beats);
      check_read(b, beats);
    end
  endtask

  // Core writes to the MPU page while host beats are checked and issued
  bit          core_mpu_writes;
  bit          traffic_done;
  int unsigned mpu_hold_cycles;

  always @(posedge clk) begin
    if (!rst && u_dut.u_regbus_arb.hold) mpu_hold_cycles <= mpu_hold_cycles + 1;
  end

  task automatic core_mpu_thread();
    bit        err;
    bit [31:0] rdata;
    while (!traffic_done) begin
      wait_cycles($urandom_range(30));
      core_access(1'b1, 16'h4038, $urandom, 1'b1, err, rdata);
      check(!err, "core MPU write");
    end
  endtask

  task automatic test_axi_random();
    deny_first[0] = 32'h0000_2000 + 32'($urandom_range(32'h3000));
    deny_last[0]  = deny_first[0] + 32'($urandom_range(200));
    deny_first[1] = 32'h0004_1000 + 32'($urandom_range(32'h2000));
    deny_last[1]  = deny_first[1] + 32'($urandom_range(100));
    deny_enable   = 1'b1;
    for (int w = 0; w < 2; w++) begin
      model.deny_first[w] = deny_first[w];
      model.deny_last[w]  = deny_last[w];
    end
    model.deny_enable = 1'b1;
    axi_burst::hot_first[0] = deny_first[0];
    axi_burst::hot_first[1] = deny_first[1];
    axi_burst::hot_enable = 1'b1;
    fork
      begin
        fork
          writer_thread(150);
          reader_thread(150);
        join
        traffic_done = 1'b1;
      end
      if (core_mpu_writes) core_mpu_thread();
    join
    compare_memories(32'hFFFF_FFFF, 0);
    if (core_mpu_writes) begin
      $display("register bus held %0d cycles for MPU writes, %0d core writes promised",
               mpu_hold_cycles, u_core.promised_writes);
      check(mpu_hold_cycles > 0, "no MPU write waited for a host beat");
      check(u_core.promised_writes > 0, "no core MPU write reached its promised cycle");
    end
    $display(
        "read beats OKAY %0d SLVERR %0d DECERR %0d, write bursts OKAY %0d SLVERR %0d DECERR %0d",
        read_resp_count[0], read_resp_count[2], read_resp_count[3], write_resp_count[0],
        write_resp_count[2], write_resp_count[3]);
    check(
        read_resp_count[2] > 0 && read_resp_count[3] > 0 && write_resp_count[2] > 0 &&
          write_resp_count[3] > 0,
        "every response seen");
  endtask

  // --------------------------------------------------------------------------
  // Directed register tests
  // --------------------------------------------------------------------------
  // Cycles with the core doorbell high, one per write of 1
  int doorbell_cycles;

  always @(posedge clk) begin
    if (rst) doorbell_cycles <= 0;
    else if (doorbell) doorbell_cycles <= doorbell_cycles + 1;
  end

  task automatic core_access(bit we, bit [15:0] addr, bit [31:0] wdata, bit priv, output bit err,
                             output bit [31:0] rdata);
    logic e;
    logic [31:0] d;
    u_core.access(we, addr, wdata, priv, e, d);
    err   = e;
    rdata = d;
  endtask

  task automatic test_regs();
    bit                 err;
    bit          [31:0] rdata;
    int unsigned        pulses_before;

    // Reset values
    expect_read(32'h000F_0000, 32'hCA5D_0100, OKAY, "SYS_ID");
    expect_read(32'h000F_000C, 32'h0004_0000, OKAY, "SYS_START_PC reset");
    expect_read(32'h000F_0008, 32'h0000_0001, OKAY, "SYS_STATUS reset");
    for (int r = 0; r < 4; r++) begin
      expect_read(32'h000F_0040 + 4 * r, 1, OKAY, "SYS_ARB_WEIGHT reset");
      expect_read(32'h000F_0050 + 4 * r, 8, OKAY, "SYS_ARB_BOUND reset");
    end

    // Arbiter settings and their clamps
    expect_write(32'h000F_0058, 6, OKAY, "bound below minimum");
    expect_read(32'h000F_0058, 7, OKAY, "bound clamped");
    expect_write(32'h000F_0054, 7, OKAY, "bound at minimum");
    expect_read(32'h000F_0054, 7, OKAY, "bound at minimum kept");
    expect_write(32'h000F_005C, 20, OKAY, "bound");
    expect_read(32'h000F_005C, 20, OKAY, "bound read back");
    expect_write(32'h000F_0044, 0, OKAY, "weight zero");
    expect_read(32'h000F_0044, 1, OKAY, "weight clamped");
    expect_write(32'h000F_0048, 9, OKAY, "weight");
    check(
        arb_cfg.bound[2] == 7 && arb_cfg.bound[3] == 20 && arb_cfg.weight[1] == 1 &&
          arb_cfg.weight[2] == 9 && arb_cfg.bound[0] == 8,
        "arb_cfg outputs");

    // Refused accesses leave registers alone
    expect_write(32'h000F_0000, 32'h1234_5678, SLVERR, "SYS_ID is read only");
    expect_read(32'h000F_0000, 32'hCA5D_0100, OKAY, "SYS_ID unchanged");
    expect_write(32'h000F_000C, 32'h0004_1000, SLVERR, "partial control write", 4'h3);
    expect_read(32'h000F_000C, 32'h0004_0000, OKAY, "SYS_START_PC unchanged");
    expect_write(32'h000F_000C, 32'h0004_1003, OKAY, "SYS_START_PC");
    expect_read(32'h000F_000C, 32'h0004_1000, OKAY, "SYS_START_PC low bits");
    check(run_ctl.start_pc == 32'h0004_1000, "run_ctl.start_pc");
    expect_read(32'h000F_0200, 0, SLVERR, "unmapped SYS offset");
    expect_write(32'h000F_0200, 0, SLVERR, "unmapped SYS offset write");
    expect_read(32'h000F_0114, 0, SLVERR, "offset past the cache registers");
    expect_write(32'h000F_0100, 32'h0000_0003, OKAY, "ICACHE_CTRL");
    expect_read(32'h000F_0100, 32'h0000_0001, OKAY, "ICACHE_CTRL.ENABLE");
    check(icache_ctl.enable, "icache_ctl.enable");
    expect_write(32'h000F_0100, 32'h0000_0000, OKAY, "ICACHE_CTRL clear");
    expect_read(32'h000F_0104, 0, OKAY, "ICACHE_INV reads as 0");
    expect_read(32'h000F_010C, 0, OKAY, "ICACHE_HITS");
    expect_read(32'h000F_0110, 0, OKAY, "ICACHE_MISSES");
    expect_read(32'h000F_2000, 0, DECERR, "unmapped page 2");
    expect_write(32'h000F_7004, 0, DECERR, "unmapped page 7");
    expect_read(32'h000F_F000, 0, DECERR, "unmapped page F");
    expect_read(32'h000F_8000, 0, SLVERR, "reserved DMA page");
    expect_read(32'h000F_6000, 0, SLVERR, "reserved IRQ page");
    expect_read(32'h0003_0000, 0, DECERR, "hole after DTCM");
    expect_write(32'h000A_0000, 0, DECERR, "hole after ITCM");

    // Host domain and the MPU lock
    expect_write(32'h000F_0028, 5, OKAY, "SYS_HOST_DOMAIN");
    check(host_domain == 5, "host_domain output");
    mpu_lock = 1'b1;
    expect_write(32'h000F_0028, 2, SLVERR, "locked SYS_HOST_DOMAIN");
    expect_read(32'h000F_0028, 5, OKAY, "SYS_HOST_DOMAIN unchanged");
    mpu_lock = 1'b0;

    // Run control from the DBG page
    run_sts.halted = 1'b1;
    pulses_before = halt_pulses;
    expect_write(32'h000F_1000, 32'h7, OKAY, "DBG_CTRL all bits");
    wait_cycles(2);
    check(halt_pulses == pulses_before + 1 && resume_pulses == 0 && step_pulses == 0, "HALT first");
    expect_write(32'h000F_1000, 32'h6, OKAY, "DBG_CTRL step and resume");
    wait_cycles(2);
    check(step_pulses == 1 && resume_pulses == 0, "STEP pulses_before RESUME");
    expect_write(32'h000F_1000, 32'h2, OKAY, "DBG_CTRL resume");
    wait_cycles(2);
    check(resume_pulses == 1, "RESUME pulse");
    expect_read(32'h000F_1000, 0, OKAY, "DBG_CTRL reads zero");
    expect_write(32'h000F_1004, 0, SLVERR, "DBG_STATUS is read only");
    run_sts.halt_cause = HALT_BREAK;
    expect_read(32'h000F_1004, 32'h7, OKAY, "DBG_STATUS halted on break");
    expect_read(32'h000F_0008, 32'h31, OKAY, "SYS_STATUS halted on break");
    run_sts.pc = 32'h0004_0120;
    expect_read(32'h000F_1008, 32'h0004_0120, OKAY, "DBG_PC read");
    expect_write(32'h000F_1008, 32'h0004_0200, OKAY, "DBG_PC write while halted");
    wait_cycles(2);
    check(set_pc_pulses == 1 && run_ctl.dbg_pc == 32'h0004_0200, "set_pc pulse");
    for (int i = 0; i < 4; i++) begin
      expect_write(32'h000F_1010 + 8 * i, 32'h0004_0000 + 16 * i + 3, OKAY, "DBG_BP_ADDR");
      expect_write(32'h000F_1014 + 8 * i, i & 1, OKAY, "DBG_BP_CTRL");
    end
    for (int i = 0; i < 4; i++) begin
      expect_read(32'h000F_1010 + 8 * i, 32'h0004_0000 + 16 * i, OKAY, "DBG_BP_ADDR read");
      expect_read(32'h000F_1014 + 8 * i, i & 1, OKAY, "DBG_BP_CTRL read");
      check(run_ctl.bp_addr[i] == 32'h0004_0000 + 16 * i && run_ctl.bp_en[i] == 1'(i & 1),
            "run_ctl breakpoints");
    end
    expect_write(32'h000F_1040, 32'h0000_2171, OKAY, "DBG_REG_SEL");
    expect_read(32'h000F_1040, 32'h0000_2171, OKAY, "DBG_REG_SEL read");
    expect_read(32'h000F_1044, 32'hDB01_1702, OKAY, "DBG_REG_DATA read");
    expect_write(32'h000F_1044, 32'hCAFE_F00D, OKAY, "DBG_REG_DATA write");
    wait_cycles(2);
    check(
        dbg_writes == 1 && last_dbg_write.wdata == 32'hCAFE_F00D &&
          last_dbg_write.cls == DBG_REG_VECTOR && last_dbg_write.idx == 5'd23 &&
          last_dbg_write.word == 2'd2,
        "dbg_reg write pulse");

    // Not halted
    run_sts.halted = 1'b0;
    expect_write(32'h000F_1008, 32'h0004_0300, SLVERR, "DBG_PC write while running");
    expect_read(32'h000F_1044, 0, SLVERR, "DBG_REG_DATA read while running");
    expect_write(32'h000F_1044, 1, SLVERR, "DBG_REG_DATA write while running");
    wait_cycles(2);
    check(set_pc_pulses == 1 && dbg_writes == 1, "refused debug writes had no effect");

    // Core side of the register bus
    core_access(1'b0, 16'h0000, 0, 1'b1, err, rdata);
    check(!err && rdata == 32'hCA5D_0100, "core reads SYS_ID");
    core_access(1'b0, 16'h0000, 0, 1'b0, err, rdata);
    check(err, "user mode SYS access refused");
    // The page slaves below answer any mode, so the refusal is the arbiter's
    core_access(1'b0, 16'h4000, 0, 1'b0, err, rdata);
    check(err, "user mode MPU page access refused");
    core_access(1'b0, 16'h8000, 0, 1'b0, err, rdata);
    check(err, "user mode DMA page access refused");
    core_access(1'b0, 16'h0080, 0, 1'b0, err, rdata);
    check(err, "user mode DTCM error register access refused");
    core_access(1'b0, 16'h1004, 0, 1'b1, err, rdata);
    check(err, "core DBG access refused");
    core_access(1'b1, 16'h3008, 32'h0000_0055, 1'b0, err, rdata);
    check(!err, "user mode loop write");
    core_access(1'b0, 16'h2000, 0, 1'b1, err, rdata);
    check(err, "core unmapped page refused");
    expect_read(32'h000F_3008, 32'h0000_0055, OKAY, "host sees core loop write");

    // Host interrupt sources
    expect_write(32'h000F_0014, 32'hFFFF_FFFF, OKAY, "SYS_HIRQ_ENABLE");
    expect_read(32'h000F_0014, 32'h0000_3FF7, OKAY, "SYS_HIRQ_ENABLE bits");
    run_sts.halted = 1'b1;
    wait_cycles(2);
    expect_read(32'h000F_0010, 32'h0000_0004, OKAY, "HALTED event");
    check(host_irq, "host_irq on HALTED");
    expect_write(32'h000F_0010, 32'h0000_0004, OKAY, "clear HALTED");
    expect_read(32'h000F_0010, 0, OKAY, "HIRQ clear");
    check(!host_irq, "host_irq cleared");
    core_access(1'b1, 16'h0018, 1, 1'b1, err, rdata);
    check(!err, "core rings the doorbell");
    expect_read(32'h000F_0010, 32'h0000_0002, OKAY, "DOORBELL event");

    // Core doorbell, one pulse for each write of 1 from either master
    begin
      int pulses;
      pulses = doorbell_cycles;
      core_access(1'b1, 16'h001C, 1, 1'b1, err, rdata);
      check(!err, "core writes SYS_DOORBELL_C");
      wait_cycles(2);
      check(doorbell_cycles == pulses + 1, "one doorbell pulse for a core write of 1");
      core_access(1'b1, 16'h001C, 0, 1'b1, err, rdata);
      wait_cycles(2);
      check(doorbell_cycles == pulses + 1, "no doorbell pulse for a write of 0");
      core_access(1'b1, 16'h001C, 1, 1'b0, err, rdata);
      check(err, "user write of SYS_DOORBELL_C refused");
      wait_cycles(2);
      check(doorbell_cycles == pulses + 1, "no doorbell pulse for a refused write");
      expect_write(32'h000F_001C, 32'h0000_0001, OKAY, "host writes SYS_DOORBELL_C");
      wait_cycles(2);
      check(doorbell_cycles == pulses + 2, "one doorbell pulse for a host write of 1");
      expect_read(32'h000F_001C, 0, OKAY, "SYS_DOORBELL_C reads as 0");
      expect_read(32'h000F_0010, 32'h0000_0002, OKAY, "core doorbell leaves SYS_HIRQ_STATUS");
    end
    expect_write(32'h000F_0014, 32'h0000_0001, OKAY, "enable FAULT only");
    check(!host_irq, "doorbell masked");
    run_sts.fault_addr = 32'h0001_2344;
    run_sts.fault_synd = 32'h8000_0305;
    run_sts.fault      = 1'b1;
    wait_cycles(2);
    run_sts.fault_addr = 32'h0;
    run_sts.fault_synd = 32'h0;
    wait_cycles(2);
    check(fault && host_irq, "fault output and host_irq");
    expect_read(32'h000F_0020, 32'h0001_2344, OKAY, "SYS_FAULT_ADDR latched");
    expect_read(32'h000F_0024, 32'h8000_0305, OKAY, "SYS_FAULT_SYND latched");
    check(fault_addr == 32'h0001_2344 && fault_synd == 32'h8000_0305, "fault outputs");
    dma_done = 4'b0100;
    dma_err  = 4'b0001;
    @(posedge clk);
    dma_done <= 4'b0;
    dma_err  <= 4'b0;
    expect_read(32'h000F_0010, 32'h0000_0143, OKAY, "DMA events");
    expect_write(32'h000F_0010, 32'h0000_0FFF, OKAY, "clear all");
    expect_read(32'h000F_0010, 32'h0, OKAY, "all clear");

    // Core reset
    expect_write(32'h000F_0004, 1, OKAY, "CORE_RESET set");
    wait_cycles(1);
    check(core_rst && halted && !fault, "core held in reset");
    expect_read(32'h000F_0008, 32'h0000_0005, OKAY, "SYS_STATUS in core reset");
    expect_write(32'h0000_0100, 32'h1122_3344, OKAY, "DTCM write during core reset");
    void'(model.write(single_write(32'h0000_0100, 32'h1122_3344)));
    expect_read(32'h0000_0100, 32'h1122_3344, OKAY, "DTCM read during core reset");
    expect_write(32'h000F_0004, 0, OKAY, "CORE_RESET clear");
    wait_cycles(1);
    check(!core_rst, "core out of reset");
    run_sts.fault = 1'b0;
    compare_memories(32'hFFFF_FFFF, 0);
  endtask

  function automatic axi_burst single_write(bit [31:0] addr, bit [31:0] data);
    axi_burst b;
    b       = new();
    b.we    = 1'b1;
    b.addr  = addr;
    b.len   = 0;
    b.size  = 2;
    b.burst = INCR;
    b.data.push_back(data);
    b.strb.push_back(4'hF);
    return b;
  endfunction

  // --------------------------------------------------------------------------
  // Host against a core that requests every cycle
  // --------------------------------------------------------------------------
  task automatic test_starve();
    rb_ready_percent = 100;
    fork
      u_core.run_stream(3000);
      begin
        for (int i = 0; i < 60; i++) begin
          if (i % 2 == 0) begin
            expect_read(32'h000F_0000, 32'hCA5D_0100, OKAY, "SYS_ID under core load");
          end else begin
            int r;
            r = 8 + $urandom_range(6);
            expect_read(32'h000F_3000 + 4 * r, model.loop_regs[r], OKAY, "loop reg under load");
          end
        end
      end
    join
    $display("host register bus wait: max %0d cycles, core accesses %0d, %0d writes promised",
             host_wait_max, u_core.stream_done, u_core.promised_writes);
    check(host_wait_max == 4, $sformatf("host wait max %0d, expected exactly 4", host_wait_max));
    check(u_core.promised_writes > 0, "no core write reached its promised cycle");
  endtask

  // --------------------------------------------------------------------------
  // Block reset in mid-burst, then an access in the first cycle after it
  // --------------------------------------------------------------------------
  task automatic test_reset();
    axi_burst long_write;
    axi_burst long_read;
    r_beat_t beats[$];
    bit [1:0] resp;
    bit [3:0] id;
    bit [31:0] data;

    expect_write(32'h000F_0050, 12, OKAY, "bound pulses_before reset");
    long_write       = new();
    long_write.we    = 1'b1;
    long_write.addr  = 32'h0000_8000;
    long_write.len   = 8'd200;
    long_write.size  = 3'd2;
    long_write.burst = INCR;
    long_write.id    = 4'd3;
    for (int n = 0; n <= 200; n++) begin
      long_write.data.push_back($urandom);
      long_write.strb.push_back(4'hF);
    end
    long_read       = new();
    long_read.we    = 1'b0;
    long_read.addr  = 32'h0000_C000;
    long_read.len   = 8'd200;
    long_read.size  = 3'd2;
    long_read.burst = INCR;
    long_read.id    = 4'd4;

    fork
      begin
        fork
          master.write(long_write, resp, id);
          master.read(long_read, beats);
        join
      end
      begin
        wait_cycles(60 + $urandom_range(40));
      end
    join_any
    disable fork;

    // Reset in mid-burst, ready outputs must stay low
    rst <= 1'b1;
    master.idle();
    wait_cycles(4);
    check(ready_in_reset == 0, "AXI ready high during reset");

    // Valid in the first cycle after reset
    rst <= 1'b0;
    axi.awvalid <= 1'b1;
    axi.awid    <= 4'd9;
    axi.awaddr  <= 32'h0000_0200;
    axi.awlen   <= 8'd0;
    axi.awsize  <= 3'd2;
    axi.awburst <= INCR;
    axi.wvalid  <= 1'b1;
    axi.wdata   <= 32'hA5A5_0001;
    axi.wstrb   <= 4'hF;
    axi.wlast   <= 1'b1;
    axi.arvalid <= 1'b1;
    axi.arid    <= 4'd10;
    axi.araddr  <= 32'h000F_0000;
    axi.arlen   <= 8'd0;
    axi.arsize  <= 3'd2;
    axi.arburst <= INCR;
    @(posedge clk);
    check(axi.awready && axi.arready, "address ready in the first cycle after reset");
    axi.awvalid <= 1'b0;
    axi.arvalid <= 1'b0;
    @(posedge clk);
    while (!axi.wready) @(posedge clk);
    axi.wvalid <= 1'b0;
    axi.bready <= 1'b1;
    axi.rready <= 1'b1;
    fork
      begin
        while (!axi.bvalid) @(posedge clk);
        check(axi.bresp == OKAY && axi.bid == 4'd9, "write after reset");
      end
      begin
        while (!axi.rvalid) @(posedge clk);
        check(axi.rresp == OKAY && axi.rid == 4'd10 && axi.rdata == 32'hCA5D_0100,
              "read after reset");
      end
    join
    @(posedge clk);
    axi.bready <= 1'b0;
    axi.rready <= 1'b0;
    void'(model.write(single_write(32'h0000_0200, 32'hA5A5_0001)));

    // State after reset
    fork
      master.collect_r();
    join_none
    expect_read(32'h000F_0050, 8, OKAY, "bound back to reset value");
    expect_read(32'h0000_0200, 32'hA5A5_0001, OKAY, "first-cycle write landed");
    expect_read(32'h0000_F000, model_word(32'h0000_F000), OKAY, "read area intact");
    // Beats of the cut burst may or may not have landed
    compare_memories(32'h0000_8000, 32'h0000_8000 + 4 * 201 - 1);
  endtask

  // --------------------------------------------------------------------------
  // Beat rate with the DTCM granting at once and no backpressure
  // --------------------------------------------------------------------------
  bit          measure;
  int unsigned w_beats;
  int unsigned w_first;
  int unsigned w_last;
  int unsigned r_beats;
  int unsigned r_first;
  int unsigned r_last;

  always @(posedge clk) begin
    if (measure && axi.wvalid && axi.wready) begin
      if (w_beats == 0) w_first <= cycle;
      w_last  <= cycle;
      w_beats <= w_beats + 1;
    end
    if (measure && axi.rvalid && axi.rready) begin
      if (r_beats == 0) r_first <= cycle;
      r_last  <= cycle;
      r_beats <= r_beats + 1;
    end
  end

  task automatic test_throughput();
    localparam int BEATS = 64;
    axi_burst          b;
    axi_burst          back;
    r_beat_t           beats        [$];
    bit          [1:0] resp;
    bit          [3:0] id;
    int unsigned       write_cycles;
    int unsigned       read_cycles;
    dtcm_gnt_percent     = 100;
    master.stall_percent = 0;
    wait_cycles(2);
    b       = new();
    b.we    = 1'b1;
    b.addr  = 32'h0000_1000;
    b.len   = 8'(BEATS - 1);
    b.size  = 3'd2;
    b.burst = INCR;
    b.id    = 4'd1;
    for (int n = 0; n < BEATS; n++) begin
      b.data.push_back($urandom);
      b.strb.push_back(4'hF);
    end
    back       = new();
    back.we    = 1'b0;
    back.addr  = b.addr;
    back.len   = b.len;
    back.size  = b.size;
    back.burst = b.burst;
    back.id    = 4'd2;
    measure    = 1'b1;
    master.write(b, resp, id);
    check(resp == model.write(b), "throughput write response");
    master.read(back, beats);
    check_read(back, beats);
    wait_cycles(2);
    measure      = 1'b0;
    write_cycles = w_last - w_first + 1;
    read_cycles  = r_last - r_first + 1;
    $display("%0d write beats in %0d cycles, %0d read beats in %0d cycles", w_beats, write_cycles,
             r_beats, read_cycles);
    check(w_beats == BEATS && write_cycles <= BEATS, "write beats slower than one a cycle");
    check(r_beats == BEATS && read_cycles <= 2 * BEATS, "read beats slower than one in two cycles");
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  initial begin
    string test;
    int    seed;
    cycle            = 0;
    errors           = 0;
    halt_pulses      = 0;
    resume_pulses    = 0;
    step_pulses      = 0;
    set_pc_pulses    = 0;
    dbg_writes       = 0;
    host_wait        = 0;
    host_wait_max    = 0;
    ready_in_reset   = 0;
    dtcm_gnt_percent = 70;
    itcm_gnt_percent = 60;
    rb_ready_percent = 80;
    deny_first       = '{default: '0};
    deny_last        = '{default: '0};
    core_mpu_writes  = 1'b0;
    measure          = 1'b0;
    w_beats          = 0;
    r_beats          = 0;
    w_first          = 0;
    w_last           = 0;
    r_first          = 0;
    r_last           = 0;
    traffic_done     = 1'b0;
    mpu_hold_cycles  = 0;
    deny_enable      = 1'b0;
    mpu_lock         = 1'b0;
    dma_done         = '0;
    dma_err          = '0;
    run_sts          = '0;
    run_sts.halted   = 1'b1;
    if (!$value$plusargs("TEST=%s", test)) test = "axi_random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model  = new(DTCM_BYTES);
    master = new(axi);
    master.idle();
    rst = 1'b1;
    wait_cycles(5);
    rst <= 1'b0;
    fork
      master.collect_r();
    join_none
    wait_cycles(2);

    case (test)
      "axi_random": test_axi_random();
      "mpu_order": begin
        core_mpu_writes        = 1'b1;
        model.mpu_reg_volatile = 1'b1;
        test_axi_random();
      end
      "regs":       test_regs();
      "starve":     test_starve();
      "reset":      test_reset();
      "throughput": test_throughput();
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $finish;
      end
    endcase

    wait_cycles(10);
    check(master.stray_beats == 0, "R beats without a burst");
    check(mpu_priv_errors == 0, "MPU lookups with supervisor permissions or reversed span");
    check(u_core.broken_promises == 0, $sformatf(
          "%0d of %0d core writes not taken in their promised cycle",
          u_core.broken_promises,
          u_core.promised_writes
          ));
    if (errors == 0) begin
      $display("TEST PASSED: %s, %0d cycles", test, cycle);
    end else begin
      $display("TEST FAILED: %s, %0d errors", test, errors);
    end
    $finish;
  end

endmodule

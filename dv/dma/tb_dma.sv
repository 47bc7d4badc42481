// ============================================================================
// tb_dma.sv : DMA engine testbench top
// ============================================================================
module tb_dma
  import cas_pkg::*;
  import dma_tb_pkg::*;
#(
    parameter bit BUILD_M = 1'b1
);

  localparam int ROW_W = BUILD_M ? DTCM_ROW_W_M : DTCM_ROW_W_N;
  localparam bit [31:0] TCM_SIZE = 32'h1 << (ROW_W + 6);
  localparam int HALF_PERIOD = 5;
  localparam int SHARE_CYCLES = 10000;
  localparam real SHARE_TOLERANCE = 0.10;

  // ==========================================================================
  // Clock, reset and units
  // ==========================================================================
  dma_tb_if tbi ();
  cas_regbus_if rb ();
  cas_regbus_if ecc_rb ();

  // The error registers stay at their reset values
  assign ecc_rb.req    = 1'b0;
  assign ecc_rb.we     = 1'b0;
  assign ecc_rb.addr   = '0;
  assign ecc_rb.wdata  = '0;
  assign ecc_rb.priv   = 1'b0;
  assign ecc_rb.host   = 1'b0;
  assign ecc_rb.commit = 1'b0;
  assign ecc_rb.drain  = 1'b0;
  cas_dtcm_if #(.ROW_W(ROW_W)) ls0_port ();
  cas_dtcm_if #(.ROW_W(ROW_W)) ls1_port ();
  cas_dtcm_if #(.ROW_W(ROW_W)) dma_port ();
  cas_dtcm_if #(.ROW_W(ROW_W)) host_port ();
  cas_mpu_if mpu ();
  cas_sysbus_if sysbus ();
  arb_cfg_t cfg;
  logic [NUM_REQ-1:0] arb_urgent;
  logic [NUM_REQ-1:0][7:0] arb_wait;

  initial begin
    tbi.clk = 1'b0;
    forever #(HALF_PERIOD) tbi.clk = !tbi.clk;
  end

  initial tbi.cycle = 0;
  always @(posedge tbi.clk) tbi.cycle <= tbi.cycle + 1;

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      cfg.weight[r] = ARB_WEIGHT_W'(1);
      cfg.bound[r]  = ARB_BOUND_W'(ARB_BOUND_RST);
    end
  end

  cas_dtcm #(
      .ROW_W(ROW_W)
  ) u_dtcm (
      .clk              (tbi.clk),
      .rst              (tbi.rst),
      .ls_rst           (1'b0),
      .ls0              (ls0_port.arbiter),
      .ls1              (ls1_port.arbiter),
      .dma              (dma_port.arbiter),
      .host             (host_port.arbiter),
      .cfg              (cfg),
      .urgent           (arb_urgent),
      .wait_cycles      (arb_wait),
      .ecc_rb           (ecc_rb),
      .mpu_lock         (1'b0),
      .ecc_corrected    (),
      .ecc_uncorrectable()
  );

  cas_dma #(
      .BUILD_M(BUILD_M),
      .ROW_W  (ROW_W)
  ) u_dut (
      .clk     (tbi.clk),
      .rst     (tbi.rst),
      .dma_rb  (rb.slave),
      .dtcm    (dma_port.requester),
      .mpu     (mpu.requester),
      .sysbus  (sysbus.master),
      .mpu_lock(tbi.mpu_lock),
      .pending (tbi.pending),
      .done    (tbi.done),
      .err     (tbi.err)
  );

  if (BUILD_M) begin : g_axi
    cas_dma_axi u_bridge (
        .clk          (tbi.clk),
        .rst          (tbi.rst),
        .sysbus       (sysbus.slave),
        .m_axi_awid   (tbi.awid),
        .m_axi_awaddr (tbi.awaddr),
        .m_axi_awlen  (tbi.awlen),
        .m_axi_awsize (tbi.awsize),
        .m_axi_awburst(tbi.awburst),
        .m_axi_awprot (tbi.awprot),
        .m_axi_awvalid(tbi.awvalid),
        .m_axi_awready(tbi.awready),
        .m_axi_wdata  (tbi.wdata),
        .m_axi_wstrb  (tbi.wstrb),
        .m_axi_wlast  (tbi.wlast),
        .m_axi_wvalid (tbi.wvalid),
        .m_axi_wready (tbi.wready),
        .m_axi_bid    (tbi.bid),
        .m_axi_bresp  (tbi.bresp),
        .m_axi_bvalid (tbi.bvalid),
        .m_axi_bready (tbi.bready),
        .m_axi_arid   (tbi.arid),
        .m_axi_araddr (tbi.araddr),
        .m_axi_arlen  (tbi.arlen),
        .m_axi_arsize (tbi.arsize),
        .m_axi_arburst(tbi.arburst),
        .m_axi_arprot (tbi.arprot),
        .m_axi_arvalid(tbi.arvalid),
        .m_axi_arready(tbi.arready),
        .m_axi_rid    (tbi.rid),
        .m_axi_rdata  (tbi.rdata),
        .m_axi_rresp  (tbi.rresp),
        .m_axi_rlast  (tbi.rlast),
        .m_axi_rvalid (tbi.rvalid),
        .m_axi_rready (tbi.rready)
    );
  end else begin : g_ahb
    cas_dma_ahb u_bridge (
        .clk         (tbi.clk),
        .rst         (tbi.rst),
        .sysbus      (sysbus.slave),
        .m_ahb_haddr (tbi.haddr),
        .m_ahb_htrans(tbi.htrans),
        .m_ahb_hwrite(tbi.hwrite),
        .m_ahb_hsize (tbi.hsize),
        .m_ahb_hburst(tbi.hburst),
        .m_ahb_hprot (tbi.hprot),
        .m_ahb_hwdata(tbi.hwdata),
        .m_ahb_hrdata(tbi.hrdata),
        .m_ahb_hready(tbi.hready),
        .m_ahb_hresp (tbi.hresp)
    );
  end

  // ==========================================================================
  // MPU stand-in and containment monitor
  // ==========================================================================
  logic [31:0] dma_addr;

  always_comb begin
    dma_addr = '0;
    for (int b = 0; b < DTCM_BANKS; b++) begin
      if (dma_port.bank_sel[b]) begin
        dma_addr = 32'({dma_port.row[b], 3'(b), 3'b000});
      end
    end
  end

  // Bursts as they reach the pins, first beat only
  logic        bus_read;
  logic        bus_write;
  logic [31:0] bus_read_addr;
  logic [31:0] bus_write_addr;

  always_comb begin
    if (BUILD_M) begin
      bus_read = tbi.arvalid && tbi.arready;
      bus_write = tbi.awvalid && tbi.awready;
      bus_read_addr = tbi.araddr;
      bus_write_addr = tbi.awaddr;
    end else begin
      bus_read = tbi.htrans == 2'b10 && tbi.hready && !tbi.hwrite;
      bus_write = tbi.htrans == 2'b10 && tbi.hready && tbi.hwrite;
      bus_read_addr = tbi.haddr;
      bus_write_addr = tbi.haddr;
    end
  end

  dma_mpu_model u_mpu (
      .clk       (tbi.clk),
      .rst       (tbi.rst),
      .port      (mpu.mpu),
      .pending   (tbi.pending),
      .dtcm_req  (dma_port.req),
      .dtcm_gnt  (dma_port.gnt),
      .dtcm_addr (dma_addr),
      .dtcm_write(!(|dma_port.rd)),
      .ar_taken  (bus_read),
      .ar_addr   (bus_read_addr),
      .aw_taken  (bus_write),
      .aw_addr   (bus_write_addr)
  );

  // ==========================================================================
  // Bench state
  // ==========================================================================
  rng_c               rng;
  memory_c            sys_mem;
  memory_c            tcm_model;
  memory_c            sys_model;
  axi_memory_c        axi;
  ahb_memory_c        ahb;
  string              test;
  int unsigned        seed;
  longint             cycle_limit;
  int                 failures;
  int                 done_count  [4];
  int                 err_count   [4];
  int                 share_grants[4];
  bit                 share_count;
  bit                 ls_load;
  bit          [31:0] share_base  [4];
  bit          [31:0] share_size;

  task automatic fail(string message);
    failures++;
    $error("%s", message);
  endtask

  always @(posedge tbi.clk) begin
    if (!tbi.rst) begin
      for (int c = 0; c < 4; c++) begin
        if (tbi.done[c]) done_count[c]++;
        if (tbi.err[c]) err_count[c]++;
      end
    end
  end

  // ==========================================================================
  // Register bus drain
  // ==========================================================================
  // The system arbiter raises drain while an MPU page write is on the bus.
  // Here a waiting change of the MPU stand-in does so, and a test can add
  // random pulses of its own.
  logic drain_random;
  bit   drain_last;
  bit   pending_last;
  int   drain_quiet;

  assign rb.drain = drain_random || u_mpu.change_req;

  // Nothing starts under drain, so pending cannot rise from low
  always @(posedge tbi.clk) begin
    if (tbi.rst) begin
      drain_last   <= 1'b0;
      pending_last <= 1'b0;
    end else begin
      if (drain_last && !pending_last && tbi.pending) begin
        fail("pending rose in the cycle after drain with nothing pending");
      end
      if (rb.drain && !tbi.pending) drain_quiet++;
      drain_last   <= rb.drain;
      pending_last <= tbi.pending;
    end
  end

  // An MPU change takes effect only once the slave has performed every burst
  // it accepted: the last beat of each read and the response of each write
  bit mpu_early_seen = 1'b0;

  always @(posedge tbi.clk) begin
    if (!tbi.rst && BUILD_M && u_mpu.change_req && !tbi.pending && !mpu_early_seen &&
        (axi.reads_out != 0 || axi.writes_out != 0)) begin
      mpu_early_seen <= 1'b1;
      fail($sformatf("MPU change takes effect with %0d reads and %0d writes not performed",
                     axi.reads_out, axi.writes_out));
    end
  end

  // Cycle watchdog
  always @(posedge tbi.clk) begin
    if (tbi.cycle > cycle_limit) begin
      $error("watchdog: no end after %0d cycles", cycle_limit);
      $display("TEST FAILED");
      $finish;
    end
  end

  // DMA bank cycles by channel, told apart by their DTCM areas
  always @(posedge tbi.clk) begin
    if (share_count && dma_port.req && dma_port.gnt) begin
      for (int c = 0; c < 4; c++) begin
        if (dma_addr >= share_base[c] && dma_addr < share_base[c] + share_size) begin
          share_grants[c]++;
        end
      end
    end
  end

  // Competing load-store traffic on the DTCM
  initial begin
    ls0_port.req  = 1'b0;
    ls1_port.req  = 1'b0;
    host_port.req = 1'b0;
    forever begin
      bit held;
      @(negedge tbi.clk);
      held = ls0_port.req && !ls0_port.gnt;
      @(posedge tbi.clk);
      #1;
      if (held && !tbi.rst) continue;
      ls0_port.req = ls_load && !tbi.rst && rng.chance(50);
      ls0_port.bank_sel = '0;
      ls0_port.bank_sel[rng.below(DTCM_BANKS)] = 1'b1;
      for (int b = 0; b < DTCM_BANKS; b++) begin
        ls0_port.row[b]   = ROW_W'(rng.next());
        ls0_port.rd[b]    = 2'b11;
        ls0_port.be[b]    = '0;
        ls0_port.wdata[b] = '0;
      end
    end
  end

  assign ls1_port.bank_sel = '0;
  assign ls1_port.row = '0;
  assign ls1_port.rd = '0;
  assign ls1_port.be = '0;
  assign ls1_port.wdata = '0;

  // ==========================================================================
  // Register and DTCM access
  // ==========================================================================
  task automatic rb_access(bit write, bit [31:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                           output bit err, input bit host = 1'b1);
    @(posedge tbi.clk);
    #1;
    rb.req    = 1'b1;
    rb.we     = write;
    rb.addr   = 16'h8000 | 16'(addr & 32'h0FFF);
    rb.wdata  = wdata;
    rb.priv   = 1'b1;
    rb.host   = host;
    rb.commit = 1'b1;
    do @(negedge tbi.clk); while (!rb.ready);
    rdata = rb.rdata;
    err   = rb.err;
    @(posedge tbi.clk);
    #1;
    rb.req = 1'b0;
  endtask

  task automatic reg_write(int chan, bit [31:0] offset, bit [31:0] data);
    bit [31:0] unused;
    bit        err;
    rb_access(1'b1, chan_reg(chan, offset), data, unused, err);
    if (err) fail($sformatf("write of channel %0d register %h refused", chan, offset));
  endtask

  task automatic reg_read(int chan, bit [31:0] offset, output bit [31:0] data);
    bit err;
    rb_access(1'b0, chan_reg(chan, offset), 32'h0, data, err);
    if (err) fail($sformatf("read of channel %0d register %h refused", chan, offset));
  endtask

  task automatic tcm_access(bit write, bit [31:0] addr, bit [63:0] wdata, output bit [63:0] rdata);
    int bank = int'(addr[5:3]);
    @(posedge tbi.clk);
    #1;
    host_port.req            = 1'b1;
    host_port.bank_sel       = '0;
    host_port.bank_sel[bank] = 1'b1;
    for (int b = 0; b < DTCM_BANKS; b++) begin
      host_port.row[b]   = addr[6+:ROW_W];
      host_port.rd[b]    = write ? 2'b00 : 2'b11;
      host_port.be[b]    = write ? 8'hFF : 8'h00;
      host_port.wdata[b] = wdata;
    end
    do @(negedge tbi.clk); while (!host_port.gnt);
    @(posedge tbi.clk);
    #1;
    host_port.req = 1'b0;
    @(negedge tbi.clk);
    rdata = host_port.rdata[bank];
  endtask

  task automatic tcm_write(bit [31:0] addr, bit [63:0] data);
    bit [63:0] unused;
    tcm_access(1'b1, addr, data, unused);
    tcm_model.write(addr, data);
  endtask

  task automatic tcm_read(bit [31:0] addr, output bit [63:0] data);
    tcm_access(1'b0, addr, 64'h0, data);
  endtask

  task automatic put_desc(bit [31:0] addr, desc_c d);
    for (int i = 0; i < 4; i++) tcm_write(addr + 32'(i * 8), d.word(i));
  endtask

  task automatic fill_tcm(bit [31:0] addr, int words);
    for (int i = 0; i < words; i++) tcm_write(addr + 32'(i * 8), {rng.next(), rng.next()});
  endtask

  // ==========================================================================
  // Chains and checks
  // ==========================================================================
  function automatic desc_c make_desc(bit dir, bit [31:0] src, bit [31:0] dst, bit [31:0] len,
                                      int rows = 1, bit [31:0] src_stride = 0,
                                      bit [31:0] dst_stride = 0);
    desc_c d = new();
    d.dir        = dir;
    d.src        = src;
    d.dst        = dst;
    d.len        = len;
    d.rows       = 16'(rows);
    d.src_stride = src_stride;
    d.dst_stride = dst_stride;
    d.irq        = 1'b1;
    d.last       = 1'b1;
    d.next       = 32'h0;
    return d;
  endfunction

  // Writes a chain to the DTCM and applies it to the reference
  task automatic load_chain(bit [31:0] base, desc_c chain[$]);
    foreach (chain[i]) begin
      chain[i].last = (i == chain.size() - 1);
      chain[i].next = base + 32'((i + 1) * 32);
      chain[i].irq  = chain[i].last;
      put_desc(base + 32'(i * 32), chain[i]);
    end
  endtask

  function automatic void apply_chain(desc_c chain[$]);
    foreach (chain[i]) reference_copy(chain[i], tcm_model, sys_model);
  endfunction

  task automatic start(int chan, bit [31:0] ptr);
    reg_write(chan, REG_DESC_PTR, ptr);
    reg_write(chan, REG_CTRL, 32'h1);
  endtask

  task automatic wait_idle(int chan, output bit [31:0] status);
    do begin
      repeat (20) @(posedge tbi.clk);
      reg_read(chan, REG_STATUS, status);
    end while (status[0]);
  endtask

  task automatic expect_done(int chan);
    bit [31:0] status;
    wait_idle(chan, status);
    if (status[2:1] != 2'b01) begin
      fail($sformatf("channel %0d ended with status %h, not done", chan, status));
    end
  endtask

  task automatic expect_error(int chan, int cause, bit [31:0] addr, bit check_addr = 1'b1);
    bit [31:0] status;
    bit [31:0] err_addr;
    wait_idle(chan, status);
    reg_read(chan, REG_ERR_ADDR, err_addr);
    if (status[2:1] != 2'b10 || int'(status[11:8]) != cause) begin
      fail($sformatf("channel %0d status %h, expected error cause %0d", chan, status, cause));
    end else if (check_addr && err_addr != addr) begin
      fail($sformatf("channel %0d error address %h, expected %h", chan, err_addr, addr));
    end else begin
      $display("channel %0d stopped with cause %0d at %h", chan, cause, err_addr);
    end
  endtask

  task automatic check_tcm(bit [31:0] addr, int words);
    bit [63:0] data;
    for (int i = 0; i < words; i++) begin
      tcm_read(addr + 32'(i * 8), data);
      if (data !== tcm_model.read(addr + 32'(i * 8))) begin
        fail($sformatf(
             "DTCM %h holds %h, expected %h",
             addr + 32'(i * 8),
             data,
             tcm_model.read(
                 addr + 32'(i * 8)
             )
             ));
        return;
      end
    end
  endtask

  task automatic check_sys(bit [31:0] addr, int words);
    for (int i = 0; i < words; i++) begin
      bit [31:0] a = addr + 32'(i * 8);
      if (sys_mem.read(a) !== sys_model.read(a)) begin
        fail($sformatf("system %h holds %h, expected %h", a, sys_mem.read(a), sys_model.read(a)));
        return;
      end
    end
  endtask

  task automatic bus_idle_check();
    if (BUILD_M && (axi.reads_out != 0 || axi.writes_out != 0)) begin
      fail($sformatf("%0d reads and %0d writes still outstanding", axi.reads_out, axi.writes_out));
    end
    if (tbi.pending) fail("pending high with every channel idle");
  endtask

  `include "dma_tests.svh"

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test)) test = "chain";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 400000;
    rng          = new(seed);
    sys_mem      = new(1'b1);
    tcm_model    = new(1'b0);
    sys_model    = new(1'b1);
    rb.req       = 1'b0;
    rb.we        = 1'b0;
    rb.addr      = '0;
    rb.wdata     = '0;
    rb.priv      = 1'b0;
    rb.host      = 1'b0;
    rb.commit    = 1'b0;
    drain_random = 1'b0;
    tbi.mpu_lock = 1'b0;
    ls_load      = 1'b0;
    share_count  = 1'b0;
    if (BUILD_M) begin
      axi = new(tbi, sys_mem, rng);
      fork
        axi.run();
      join_none
    end else begin
      ahb = new(tbi, sys_mem, rng);
      fork
        ahb.run();
      join_none
    end

    tbi.rst = 1'b1;
    repeat (5) @(posedge tbi.clk);
    #1;
    tbi.rst = 1'b0;

    run_test(test);

    repeat (50) @(posedge tbi.clk);
    bus_idle_check();
    if (u_mpu.violations != 0) fail("MPU stand-in reported violations");
    if (BUILD_M && axi.bursts_bad) fail("AXI burst with a wrong size, type or strobe");
    if (!BUILD_M && ahb.bursts_bad) fail("AHB transfer with a wrong size");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// ============================================================================
// tb_regbus_arb.sv : register bus arbiter against the core write protocol
// ============================================================================
module tb_regbus_arb;
  import cas_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int CYCLES = 200000;
  localparam int HOST_BOUND = 4;

  logic clk;
  logic rst;
  logic host_mem_pending;
  logic mpu_drain;

  cas_regbus_if core_rb ();
  cas_regbus_if host_rb ();
  cas_regbus_if sys_rb ();
  cas_regbus_if dbg_rb ();
  cas_regbus_if loop_rb ();
  cas_regbus_if mpu_rb ();
  cas_regbus_if dma_rb ();
  cas_regbus_if ecc_rb ();

  cas_regbus_arb u_dut (
      .clk             (clk),
      .rst             (rst),
      .core_rb         (core_rb.slave),
      .host_rb         (host_rb.slave),
      .sys_rb          (sys_rb.master),
      .dbg_rb          (dbg_rb.master),
      .loop_rb         (loop_rb.master),
      .mpu_rb          (mpu_rb.master),
      .dma_rb          (dma_rb.master),
      .ecc_rb          (ecc_rb.master),
      .host_mem_pending(host_mem_pending),
      .mpu_drain       (mpu_drain)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // ==========================================================================
  // Slaves
  // ==========================================================================
  // The MPU page waits on a pending flag that, like the DMA's, starts nothing
  // new while drain is high. The other pages are always ready.
  logic dma_pending;

  assign sys_rb.ready  = 1'b1;
  assign sys_rb.err    = 1'b0;
  assign sys_rb.rdata  = 32'h5;
  assign dbg_rb.ready  = 1'b1;
  assign dbg_rb.err    = 1'b0;
  assign dbg_rb.rdata  = '0;
  assign loop_rb.ready = 1'b1;
  assign loop_rb.err   = 1'b0;
  assign loop_rb.rdata = 32'h3;
  assign mpu_rb.ready  = !(mpu_rb.we && dma_pending);
  assign mpu_rb.err    = 1'b0;
  assign mpu_rb.rdata  = 32'h4;
  assign dma_rb.ready  = 1'b1;
  assign dma_rb.err    = 1'b0;
  assign dma_rb.rdata  = 32'h8;
  assign ecc_rb.ready  = 1'b1;
  assign ecc_rb.err    = 1'b0;
  assign ecc_rb.rdata  = 32'h9;

  // ==========================================================================
  // Core, as the LSU drives it
  // ==========================================================================
  // The core keeps its own record of the promised cycle and checks the
  // arbiter's promise against it.
  logic            core_window;
  logic            core_accept;
  int unsigned     windows;
  int unsigned     windows_missed;
  int unsigned     writes_done;
  int unsigned     host_due_seen;
  int unsigned     errors;

  assign core_accept = core_rb.req && core_rb.ready && !core_rb.err && core_rb.we && !core_window;

  function automatic bit [15:0] pick_addr();
    case ($urandom_range(3))
      0: return 16'h0000;
      1: return 16'h3000 | 16'({$urandom_range(7), 2'b00});
      2: return 16'h4000 | 16'({$urandom_range(7), 2'b00});
      default: return 16'h8000 | 16'({$urandom_range(7), 2'b00});
    endcase
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 10) $display("[%0t] ERROR %s", $time, text);
  endtask

  // Every cycle: the core keeps its access, starts a new one or commits
  always @(posedge clk) begin
    if (rst) begin
      core_window    <= 1'b0;
      core_rb.req    <= 1'b0;
      core_rb.commit <= 1'b0;
    end else begin
      core_window <= core_accept;
      if (core_rb.promise !== core_window) begin
        fail($sformatf("arbiter promise %b, expected %b", core_rb.promise, core_window));
      end
      if (core_window && core_rb.req && (!core_rb.ready || core_rb.err)) begin
        fail("core write lost its promised cycle");
      end
      if (core_rb.req && core_rb.we && core_rb.commit && core_rb.ready) begin
        writes_done++;
      end
      if (core_window && !core_rb.commit) windows_missed++;
      if (core_window) windows++;

      // Next access, or the commit decision for a promised cycle
      if (core_accept) begin
        core_rb.commit <= $urandom_range(3) != 0;
      end else begin
        core_rb.commit <= 1'b0;
      end
      if ((core_window && core_rb.commit) || (core_rb.req && !core_rb.we && core_rb.ready) ||
          !core_rb.req) begin
        core_rb.req  <= $urandom_range(3) != 0;
        core_rb.we   <= $urandom_range(3) != 0;
        core_rb.addr <= pick_addr();
      end
    end
  end

  assign core_rb.wdata = 32'h1234_5678;
  assign core_rb.priv  = 1'b1;
  assign core_rb.host  = 1'b0;
  assign core_rb.drain = 1'b0;

  // ==========================================================================
  // Host, holding each access until it is done
  // ==========================================================================
  int host_wait;
  int host_wait_max;

  always @(posedge clk) begin
    if (rst) begin
      host_rb.req <= 1'b0;
      host_wait   <= 0;
    end else begin
      if (host_rb.req && host_rb.ready) begin
        host_rb.req <= 1'b0;
      end else if (!host_rb.req && $urandom_range(3) == 0) begin
        host_rb.req  <= 1'b1;
        host_rb.we   <= $urandom_range(1) != 0;
        host_rb.addr <= pick_addr();
      end
      if (host_rb.req && !u_dut.host_grant) begin
        host_wait <= host_wait + 1;
        if (host_wait + 1 > host_wait_max) host_wait_max <= host_wait + 1;
        if (host_wait + 1 > HOST_BOUND) fail($sformatf("host waited %0d cycles", host_wait + 1));
      end else begin
        host_wait <= 0;
      end
      if (u_dut.host_due && core_rb.req && core_rb.we) host_due_seen++;
    end
  end

  assign host_rb.wdata  = 32'h8765_4321;
  assign host_rb.priv   = 1'b1;
  assign host_rb.host   = 1'b1;
  assign host_rb.commit = 1'b1;
  assign host_rb.drain  = 1'b0;

  // ==========================================================================
  // Pending flags of the other requesters
  // ==========================================================================
  // Host beats are not checked while an MPU write is on the bus, and the DMA
  // starts nothing while drain is high, so neither flag rises then.
  always @(posedge clk) begin
    if (rst) begin
      host_mem_pending <= 1'b0;
      dma_pending      <= 1'b0;
    end else begin
      if (host_mem_pending) host_mem_pending <= $urandom_range(3) != 0;
      else if (!mpu_drain) host_mem_pending <= $urandom_range(7) == 0;
      if (dma_pending) dma_pending <= $urandom_range(3) != 0;
      else if (!mpu_rb.drain) dma_pending <= $urandom_range(7) == 0;
    end
  end

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    rst = 1'b1;
    errors = 0;
    host_wait_max = 0;
    repeat (4) @(posedge clk);
    #1;
    rst = 1'b0;
    repeat (CYCLES) @(posedge clk);
    $display("%0d promised cycles, %0d not committed, %0d writes, %0d host turns on a core write",
             windows, windows_missed, writes_done, host_due_seen);
    $display("longest host wait %0d cycles", host_wait_max);
    if (windows_missed == 0 || host_due_seen == 0) fail("promise cases not exercised");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

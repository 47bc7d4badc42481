// ============================================================================
// tb_cas_common.sv : testbench of the RAM and synchronizer wrappers
// ============================================================================
module tb_cas_common;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int TESTERS = 6;
  localparam int ODD_SHAPE = 5;
  localparam int MIN_CHECKS = 100;

  logic clk;

  int   errors [TESTERS];
  int   checks [TESTERS];
  logic done   [TESTERS];
  int   collisions;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Shapes mapped to ASAP7 macros
  // --------------------------------------------------------------------------
  cas_ram_sp_tester #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_dtcm_half (
      .clk   (clk),
      .errors(errors[0]),
      .checks(checks[0]),
      .done  (done[0])
  );

  cas_ram_sp_tester #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_itcm_quarter (
      .clk   (clk),
      .errors(errors[1]),
      .checks(checks[1]),
      .done  (done[1])
  );

  cas_ram_sp_tester #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_loop_buffer (
      .clk   (clk),
      .errors(errors[2]),
      .checks(checks[2]),
      .done  (done[2])
  );

  cas_ram_1r1w_tester #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_dma_pool (
      .clk       (clk),
      .errors    (errors[3]),
      .checks    (checks[3]),
      .collisions(collisions),
      .done      (done[3])
  );

  cas_sync_tester #(
      .WIDTH(16)
  ) u_irq_sync (
      .clk   (clk),
      .errors(errors[4]),
      .checks(checks[4]),
      .done  (done[4])
  );

  // --------------------------------------------------------------------------
  // Shape without a macro, behavioural model only
  // --------------------------------------------------------------------------
`ifdef CAS_ASAP7_MACROS
  assign errors[ODD_SHAPE] = 0;
  assign checks[ODD_SHAPE] = 0;
  assign done[ODD_SHAPE]   = 1'b1;
`else
  cas_ram_sp_tester #(
      .DEPTH(100),
      .WIDTH(7)
  ) u_odd_shape (
      .clk   (clk),
      .errors(errors[ODD_SHAPE]),
      .checks(checks[ODD_SHAPE]),
      .done  (done[ODD_SHAPE])
  );
`endif

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  initial begin
    int total_errors;
    int cycle;

    // Testers clear their done flags at time zero, so look after one edge
    @(posedge clk);
    cycle = 1;
    while (!(done.and()) && cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    if (cycle >= WATCHDOG_CYCLES)
      $fatal(1, "[ERROR] watchdog: testers not done after %0d cycles", cycle);

    total_errors = 0;
    for (int i = 0; i < TESTERS; i++) begin
      $display("tester %0d: %0d checks, %0d errors", i, checks[i], errors[i]);
      total_errors += errors[i];
`ifdef CAS_ASAP7_MACROS
      if (i == ODD_SHAPE) continue;
`endif
      if (checks[i] < MIN_CHECKS) begin
        total_errors++;
        $display("[ERROR] tester %0d made only %0d checks", i, checks[i]);
      end
    end
    $display("read-during-write collisions checked: %0d", collisions);
    if (collisions < 10) begin
      total_errors++;
      $display("[ERROR] too few read-during-write collisions");
    end

    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total_errors);
    $finish;
  end

endmodule

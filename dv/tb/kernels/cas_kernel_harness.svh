// ============================================================================
// cas_kernel_harness.svh : top-level harness of the kernel bench
// ============================================================================
cas_tb_ctl_if ctl ();
cas_tb_axi_if axi (.clk(ctl.clk));
cas_tb_dma_if dma (.clk(ctl.clk));

// ----------------------------------------------------------------------------
// Design
// ----------------------------------------------------------------------------
cas_pkg::trace_t trace;
logic            dma_busy;

cas_tb_dut #(
    .HALF_PERIOD(HALF_PERIOD)
) u_dut (
    .ctl     (ctl),
    .axi     (axi),
    .dma     (dma),
    .trace   (trace),
    .dma_busy(dma_busy)
);

// ----------------------------------------------------------------------------
// Monitors
// ----------------------------------------------------------------------------
cas_env env;
int     port_errors;
bit     host_reset_check;

initial port_errors = 0;

// Trace and port rules are judged at the falling edge. The ready check
// starts one edge into reset because rst_n is synchronous.
logic reset_taken;
always @(posedge ctl.clk) reset_taken <= !ctl.rst_n;

always @(negedge ctl.clk) begin
  if (env != null && ctl.rst_n === 1'b1) env.sb.sample(trace);
  if (host_reset_check && reset_taken === 1'b1 && ctl.rst_n === 1'b0 &&
      (axi.awready || axi.wready || axi.arready)) begin
    port_errors++;
    if (port_errors < 5) $display("[ERROR] host port ready while rst_n is low");
  end
  if (ctl.rst_n === 1'b1 && dma_busy) begin
    port_errors++;
    if (port_errors < 5) $display("[ERROR] DMA master is not idle");
  end
end

// ----------------------------------------------------------------------------
// Failure
// ----------------------------------------------------------------------------
// A failure ends the run with $finish, not $fatal, so that the simulator
// still writes the coverage file of the failing test.
function automatic void fail(string reason);
  $display("TEST FAILED: %s", reason);
  $finish;
endfunction

// ----------------------------------------------------------------------------
// Memory images
// ----------------------------------------------------------------------------
// Hex values of a file, one or two a line, with comment lines skipped
function automatic void read_values(string path, int per_line, output logic [31:0] values[$]);
  int           handle;
  string        line;
  logic  [31:0] first;
  logic  [31:0] second;
  values.delete();
  handle = $fopen(path, "r");
  if (handle == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end
  while (!$feof(
      handle
  )) begin
    line = "";
    void'($fgets(line, handle));
    if (line.len() < 8 || line.substr(0, 1) == "//") continue;
    if (per_line == 1 && $sscanf(line, "%h", first) == 1) begin
      values.push_back(first);
    end else if (per_line == 2 && $sscanf(line, "%h %h", first, second) == 2) begin
      values.push_back(first);
      values.push_back(second);
    end else begin
      fail($sformatf("unparsed line in %s: %s", path, line));
      break;
    end
  end
  $fclose(handle);
endfunction

// DTCM image of address and word pairs, written in runs of consecutive words
task automatic load_image(string path);
  logic [31:0] pairs[$];
  logic [31:0] run[$];
  logic [31:0] run_start;
  read_values(path, 2, pairs);
  for (int index = 0; index < pairs.size(); index += 2) begin
    if (run.size() > 0 && pairs[index] != run_start + 32'(4 * run.size())) begin
      env.load_data(run_start, run);
      run.delete();
    end
    if (run.size() == 0) run_start = pairs[index];
    run.push_back(pairs[index+1]);
  end
  if (run.size() > 0) env.load_data(run_start, run);
endtask

// ----------------------------------------------------------------------------
// Watchdog
// ----------------------------------------------------------------------------
// The limit is compared after each edge, not taken once at time 0, because
// the test sets it from the kernel it runs.
int watchdog_cycles;

initial begin
  int cycles = 0;
  do begin
    @(posedge ctl.clk);
    cycles++;
  end while (cycles < watchdog_cycles);
  fail($sformatf("cycle watchdog after %0d cycles", watchdog_cycles));
end

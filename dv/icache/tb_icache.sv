// ============================================================================
// tb_icache.sv : instruction cache unit testbench
// ============================================================================
`timescale 1ns / 1ps

module tb_icache
  import cas_pkg::*;
  import cas_fetch_pkg::*;
;

  localparam int HALF_PERIOD = 5;
  localparam logic [31:0] CODE_BASE = 32'h8000_0000;
  localparam int TAGS = 4;
  localparam int SETS_USED = 4;
  localparam int LINES = TAGS * SETS_USED * 2;
  localparam int WATCHDOG = 400000;

  // --------------------------------------------------------------------------
  // Clock and unit
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  always #(HALF_PERIOD) clk = !clk;

  logic                                 rst;
  logic                                 core_rst;
  icache_ctl_t                          ctl;
  icache_sts_t                          sts;
  logic                                 changed;
  logic                                 mpu_changed;
  logic                                 look;
  logic        [LINE_ADDR_W-1:0]        look_line;
  logic                                 look_window;
  logic                                 look_allow;
  logic                                 hold;
  logic                                 pf_look;
  logic        [     ADDR_W-1:0]        pf_addr;
  logic        [            1:0]        f2_cached;
  logic        [            1:0]        f2_miss;
  logic        [            1:0]        f2_error;
  logic        [            1:0][255:0] f2_data;
  logic                                 f2_wait;
  logic        [            1:0]        f2_wait_lines;
  logic                                 f1_flush;

  cas_refill_if bus ();

  cas_icache u_dut (
      .clk          (clk),
      .rst          (rst),
      .core_rst     (core_rst),
      .ctl          (ctl),
      .sts          (sts),
      .changed      (changed),
      .mpu_changed  (mpu_changed),
      .mpu_drain    (1'b0),
      .look         (look),
      .look_line    (look_line),
      .look_window  (look_window),
      .look_allow   (look_allow),
      .look_priv    (1'b1),
      .hold         (hold),
      .pf_look      (pf_look),
      .pf_addr      (pf_addr),
      .f2_cached    (f2_cached),
      .f2_miss      (f2_miss),
      .f2_error     (f2_error),
      .f2_data      (f2_data),
      .f2_wait      (f2_wait),
      .f2_wait_lines(f2_wait_lines),
      .f1_flush     (f1_flush),
      .bus          (bus)
  );

  // --------------------------------------------------------------------------
  // Test state
  // --------------------------------------------------------------------------
  string       test;
  int          errors;
  longint      cycle;
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return int'(rand32() % 100) < percent;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Line pool: four tags in four sets of each half, so two ways overflow
  function automatic logic [LINE_ADDR_W-1:0] pool_line(int index);
    int tag = index / (SETS_USED * 2);
    int set = (index / 2) % SETS_USED;
    int half = index % 2;
    return LINE_ADDR_W'((CODE_BASE + 32'(tag * 4096 + set * 64 + half * 32)) >> 5);
  endfunction

  // --------------------------------------------------------------------------
  // System memory, one version number a line
  // --------------------------------------------------------------------------
  // A line's data is made from its address and version. A changed line may be
  // read stale until its invalidation takes effect.
  int version      [logic [LINE_ADDR_W-1:0]];
  int stale_version[logic [LINE_ADDR_W-1:0]];
  bit denied       [logic [LINE_ADDR_W-1:0]];

  function automatic logic [255:0] line_data(logic [LINE_ADDR_W-1:0] line, int ver);
    logic [255:0] data;
    for (int w = 0; w < 8; w++) begin
      data[w*32+:32] = {line[22:0], 9'(ver)} ^ (32'h9E37_79B9 * 32'(w + 1));
    end
    return data;
  endfunction

  function automatic int version_of(logic [LINE_ADDR_W-1:0] line);
    return version.exists(line) ? version[line] : 0;
  endfunction

  function automatic bit is_denied(logic [LINE_ADDR_W-1:0] line);
    return denied.exists(line) && denied[line];
  endfunction

  // --------------------------------------------------------------------------
  // Refill slave
  // --------------------------------------------------------------------------
  typedef struct {
    logic [LINE_ADDR_W-1:0] line;
    int                     ver;
    longint                 due;
    int                     beat;
    int                     error_beat;
  } read_t;

  read_t reads           [$];
  int    accept_pct;
  int    latency_max;
  int    error_pct;
  bit    slave_hold;
  int    max_outstanding;
  int    refills;
  int    refills_of      [logic [LINE_ADDR_W-1:0]];

  logic  accept_now;

  assign bus.ar_ready = !rst && accept_now;

  always @(negedge clk) begin
    accept_now = chance(accept_pct);
  end

  always @(posedge clk) begin
    if (rst) begin
      reads.delete();
    end else if (bus.ar_valid && bus.ar_ready) begin
      read_t read;
      read.line = bus.ar_addr[ADDR_W-1:5];
      read.ver = version_of(read.line);
      read.due = cycle + 1 + longint'(rand32() % (latency_max + 1));
      read.beat = 0;
      read.error_beat = chance(error_pct) ? int'(rand32() % 4) : -1;
      if (bus.ar_addr[4:0] != 0) fail($sformatf("refill address %08h not aligned", bus.ar_addr));
      if (is_denied(read.line)) fail($sformatf("refill of denied line %08h", bus.ar_addr));
      if (bus.ar_addr[31:20] == 0) fail($sformatf("refill inside the window %08h", bus.ar_addr));
      reads.push_back(read);
      refills++;
      refills_of[read.line] = refills_of.exists(read.line) ? refills_of[read.line] + 1 : 1;
      if (reads.size() > max_outstanding) max_outstanding = reads.size();
      if (reads.size() > 2) fail($sformatf("%0d refills outstanding", reads.size()));
    end
  end

  // Beats in request order, with a transient error on a chosen beat, and an
  // early last beat with it half of the time as the AHB bridge gives
  always @(negedge clk) begin
    bus.r_valid = 1'b0;
    bus.r_last  = 1'b0;
    bus.r_err   = 1'b0;
    bus.r_data  = '0;
    if (!rst && !slave_hold && reads.size() != 0 && reads[0].due <= cycle && chance(80)) begin
      logic [255:0] data;
      data = line_data(reads[0].line, reads[0].ver);
      bus.r_valid = 1'b1;
      bus.r_data = data[reads[0].beat*64+:64];
      bus.r_err = reads[0].beat == reads[0].error_beat;
      if (bus.r_err) bus.r_data = {rand32(), rand32()};
      bus.r_last = reads[0].beat == 3 || (bus.r_err && reads[0].error_beat[0]);
    end
  end

  always @(posedge clk) begin
    if (!rst && bus.r_valid) begin
      reads[0].beat++;
      if (bus.r_last) void'(reads.pop_front());
    end
  end

  // --------------------------------------------------------------------------
  // Fetcher model, F1 and F2 as the line fetcher drives them
  // --------------------------------------------------------------------------
  bit                       f1_busy;
  logic   [LINE_ADDR_W-1:0] f1_line;
  bit                       f1_window;
  bit                       f2_valid;
  logic   [LINE_ADDR_W-1:0] f2_line;
  bit                       f2_window;
  bit                       f2_allow;
  bit                       fetch_on;
  int                       wait_cycles;
  int                       done_lookups;
  int                       error_lines;
  int                       misses_seen;
  int                       inv_pending_line [$];
  longint                   inv_effect_cycle;
  int                       forward_count;

  always_comb begin
    f2_wait       = 1'b0;
    f2_wait_lines = '0;
    if (f2_valid && f2_allow && (f2_miss[0] || (f2_window && f2_miss[1]))) begin
      f2_wait       = 1'b1;
      f2_wait_lines = {f2_window && f2_miss[1], f2_miss[0]};
    end
  end

  always_comb begin
    look        = fetch_on && f1_busy && !hold && !f2_wait && !rst && !core_rst;
    look_line   = f1_line;
    look_window = f1_window;
    if (pf_look) begin
      look_allow = !is_denied(pf_addr[ADDR_W-1:5]);
    end else begin
      look_allow = !is_denied(f1_line) && !(f1_window && is_denied(f1_line + 1));
    end
  end

  function automatic void check_line(int k, logic [LINE_ADDR_W-1:0] line);
    int ver = version_of(line);
    if (!f2_cached[k]) begin
      if (line[LINE_ADDR_W-1-:12] != 0 && ctl.enable) fail($sformatf("line %07h not cached", line));
      return;
    end
    if (f2_error[k]) begin
      error_lines++;
      return;
    end
    if (f2_data[k] == line_data(line, ver)) return;
    if (stale_version.exists(line) && f2_data[k] == line_data(line, stale_version[line])) return;
    fail($sformatf(
         "line %07h returned data of no version (now %0d): %h, expected %h",
         line,
         ver,
         f2_data[k][63:0],
         line_data(
             line, ver
         ) & 256'hFFFF_FFFF_FFFF_FFFF
         ));
  endfunction

  always @(posedge clk) begin
    if ($test$plusargs("trace"))
      $display(
          "c%0d look %b line %07h win %b hold %b | f2v %b cached %b miss %b fwd %b rdy %b way %b | slots busy %b full %b line %07h %07h | inst %b",
          cycle,
          look,
          f1_line,
          f1_window,
          hold,
          f2_valid,
          f2_cached,
          f2_miss,
          u_dut.f2_forward_q,
          u_dut.f2_ready_q,
          u_dut.f2_way_q,
          u_dut.slot_busy,
          u_dut.slot_full,
          u_dut.slot_line[0],
          u_dut.slot_line[1],
          u_dut.install
      );
    cycle++;
    if (rst || core_rst) begin
      f1_busy  <= 1'b0;
      f2_valid <= 1'b0;
    end else begin
      // F2 judgement
      if (f2_valid && !f1_flush) begin
        if (f2_wait) begin
          wait_cycles++;
        end else if (f2_allow) begin
          check_line(0, f2_line);
          if (f2_window) check_line(1, f2_line + 1);
          done_lookups++;
        end
      end
      f2_valid <= look && !f1_flush;
      if (look) begin
        f2_line   <= f1_line;
        f2_window <= f1_window;
        f2_allow  <= look_allow;
      end
      // Next F1 request: again after a retry, a new one after a lookup
      if (f1_flush) begin
        f1_busy <= 1'b0;
      end else if (look) begin
        f1_busy <= 1'b0;
      end
      if (f2_valid && f2_wait && !f1_flush) begin
        f1_busy   <= 1'b1;
        f1_line   <= f2_line;
        f1_window <= f2_window;
      end else if (!f1_busy && !look && !(f2_valid && f2_wait) && fetch_on) begin
        f1_busy   <= 1'b1;
        f1_line   <= pool_line(int'(rand32() % LINES));
        f1_window <= chance(50);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register pulses
  // --------------------------------------------------------------------------
  task automatic pulse_inv_line(logic [LINE_ADDR_W-1:0] line);
    @(negedge clk);
    ctl.inv_line = 1'b1;
    ctl.inv_addr = {line, 5'b0} + 32'(rand32() % 32);
    @(negedge clk);
    ctl.inv_line = 1'b0;
  endtask

  task automatic pulse_inv_all();
    @(negedge clk);
    ctl.inv_all = 1'b1;
    @(negedge clk);
    ctl.inv_all = 1'b0;
  endtask

  // A changed line may read stale until the invalidation has taken effect
  task automatic change_line(logic [LINE_ADDR_W-1:0] line, bit all);
    stale_version[line] = version_of(line);
    version[line] = version_of(line) + 1;
    if (all) pulse_inv_all();
    else pulse_inv_line(line);
    repeat (2) @(negedge clk);
    stale_version.delete(line);
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_random();
    fetch_on = 1'b1;
    for (int round = 0; round < 400; round++) begin
      int choice = int'(rand32() % 100);
      run_cycles(20 + int'(rand32() % 60));
      if (choice < 40) begin
        change_line(pool_line(int'(rand32() % LINES)), 1'b0);
      end else if (choice < 50) begin
        change_line(pool_line(int'(rand32() % LINES)), 1'b1);
      end else if (choice < 60) begin
        @(negedge clk);
        f1_flush = 1'b1;
        @(negedge clk);
        f1_flush = 1'b0;
      end
    end
    fetch_on = 1'b0;
    run_cycles(200);
  endtask

  // Counters on a known sequence: one miss, a forward, then hits
  task automatic test_counters();
    logic [LINE_ADDR_W-1:0] line = pool_line(5);
    error_pct = 0;
    @(negedge clk);
    ctl.clear_hits   = 1'b1;
    ctl.clear_misses = 1'b1;
    @(negedge clk);
    ctl.clear_hits   = 1'b0;
    ctl.clear_misses = 1'b0;
    run_cycles(2);
    if (sts.hits != 0 || sts.misses != 0) fail("counters not cleared");
    f1_line   = line;
    f1_window = 1'b0;
    f1_busy   = 1'b1;
    fetch_on  = 1'b1;
    wait (done_lookups == 1);
    fetch_on = 1'b0;
    wait (reads.size() == 0 && u_dut.u_refill.busy == '0);
    run_cycles(2);
    if (sts.misses != 2)
      fail($sformatf("misses %0d after one demand and its prefetch", sts.misses));
    if (sts.hits != 0) fail($sformatf("hits %0d after a miss", sts.hits));
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      f1_line   = line;
      f1_window = 1'b1;
      f1_busy   = 1'b1;
      fetch_on  = 1'b1;
      wait (done_lookups == n + 2);
      fetch_on = 1'b0;
      run_cycles(2);
    end
    if (sts.hits != 6) fail($sformatf("hits %0d after three window hits", sts.hits));
    if (sts.misses != 2) fail($sformatf("misses %0d after hits", sts.misses));
    // An invalidation of another line of the same set and half leaves it
    pulse_inv_line(pool_line(13));
    run_cycles(2);
    @(negedge clk);
    f1_line   = line;
    f1_window = 1'b1;
    f1_busy   = 1'b1;
    fetch_on  = 1'b1;
    wait (done_lookups == 5);
    fetch_on = 1'b0;
    run_cycles(2);
    if (sts.hits != 8) fail($sformatf("hits %0d after an invalidation of a neighbour", sts.hits));
    if (sts.misses != 2)
      fail($sformatf("misses %0d after an invalidation of a neighbour", sts.misses));
    @(negedge clk);
    ctl.clear_misses = 1'b1;
    @(negedge clk);
    ctl.clear_misses = 1'b0;
    run_cycles(2);
    if (sts.misses != 0) fail($sformatf("misses %0d after a clear", sts.misses));
    if (sts.hits != 8) fail($sformatf("hits %0d after a clear of the misses", sts.hits));
    @(negedge clk);
    ctl.clear_hits = 1'b1;
    @(negedge clk);
    ctl.clear_hits = 1'b0;
    run_cycles(2);
    if (sts.hits != 0) fail($sformatf("hits %0d after a clear", sts.hits));
  endtask

  // One single-line lookup, run to its end with no refill left in flight
  task automatic fetch_one(logic [LINE_ADDR_W-1:0] line);
    int lookups_before = done_lookups;
    @(negedge clk);
    f1_line   = line;
    f1_window = 1'b0;
    f1_busy   = 1'b1;
    fetch_on  = 1'b1;
    wait (done_lookups == lookups_before + 1);
    fetch_on = 1'b0;
    wait (reads.size() == 0 && u_dut.u_refill.busy == '0);
    run_cycles(2);
  endtask

  function automatic int refills_of_line(logic [LINE_ADDR_W-1:0] line);
    return refills_of.exists(line) ? refills_of[line] : 0;
  endfunction

  // Three lines of one set and half: the LRU line goes, the recent one stays
  task automatic test_replace();
    logic [LINE_ADDR_W-1:0] first = pool_line(1);
    logic [LINE_ADDR_W-1:0] second = pool_line(9);
    logic [LINE_ADDR_W-1:0] third = pool_line(17);
    error_pct = 0;
    fetch_one(first);
    fetch_one(second);
    fetch_one(second);
    fetch_one(third);
    fetch_one(second);
    if (refills_of_line(second) != 1)
      fail($sformatf("the recently used line was refilled %0d times", refills_of_line(second)));
    fetch_one(first);
    if (refills_of_line(first) != 2)
      fail($sformatf("the least recently used line was refilled %0d times", refills_of_line(first)
           ));
    fetch_one(third);
    if (refills_of_line(third) != 2)
      fail(
          $sformatf(
          "the line after the refill of the LRU line was refilled %0d times", refills_of_line(third)
          ));
  endtask

  // Core reset with both slots reading, and new data behind them
  task automatic test_core_reset();
    fetch_on = 1'b1;
    latency_max = 60;
    for (int round = 0; round < 30; round++) begin
      run_cycles(20 + int'(rand32() % 40));
      wait (reads.size() == 2 || u_dut.u_refill.busy != 0);
      // Every line changes under the reset, and none may read old afterwards
      for (int index = 0; index < LINES; index++) begin
        version[pool_line(index)] = version_of(pool_line(index)) + 1;
      end
      @(negedge clk);
      core_rst = 1'b1;
      run_cycles(1 + int'(rand32() % 4));
      core_rst = 1'b0;
      run_cycles(int'(rand32() % 200));
    end
    fetch_on = 1'b0;
    run_cycles(400);
  endtask

  // Slots held by a slave that stops, then lets go
  task automatic test_hold();
    fetch_on   = 1'b1;
    slave_hold = 1'b1;
    run_cycles(3000);
    if (max_outstanding > 2) fail("more than two refills outstanding");
    slave_hold = 1'b0;
    run_cycles(2000);
    fetch_on = 1'b0;
    run_cycles(200);
  endtask

  // An MPU write in the cycle of a lookup drops the refill before the bus
  task automatic test_mpu();
    fetch_on = 1'b1;
    for (int round = 0; round < 200; round++) begin
      logic [LINE_ADDR_W-1:0] line = pool_line(int'(rand32() % LINES));
      run_cycles(5 + int'(rand32() % 20));
      // The write waits for refills checked under the old settings, as the MPU does
      while (bus.pending) @(negedge clk);
      @(negedge clk);
      denied[line] = !is_denied(line);
      mpu_changed  = 1'b1;
      @(negedge clk);
      mpu_changed = 1'b0;
    end
    fetch_on = 1'b0;
    run_cycles(200);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'(seed) * 32'd2654435761 + 32'd7;
    if (rng_state == 0) rng_state = 1;
    accept_pct  = 70;
    latency_max = 12;
    error_pct   = 10;
    slave_hold  = 1'b0;
    fetch_on    = 1'b0;
    f1_flush    = 1'b0;
    mpu_changed = 1'b0;
    ctl         = '0;
    ctl.enable  = 1'b1;
    core_rst    = 1'b0;
    rst         = 1'b1;
    run_cycles(5);
    rst = 1'b0;
    run_cycles(2);
    case (test)
      "random":     test_random();
      "counters":   test_counters();
      "core_reset": test_core_reset();
      "hold":       test_hold();
      "mpu":        test_mpu();
      "replace":    test_replace();
      default:      fail($sformatf("unknown test %s", test));
    endcase
    if (done_lookups == 0) fail("no lookup finished");
    $display("lookups %0d, waits %0d, refills %0d, error lines %0d, most outstanding %0d",
             done_lookups, wait_cycles, refills, error_lines, max_outstanding);
    $display("hits %0d, misses %0d", sts.hits, sts.misses);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

endmodule

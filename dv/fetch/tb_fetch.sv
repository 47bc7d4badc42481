// ============================================================================
// tb_fetch.sv : fetch unit testbench with a stand-in commit stage
// ============================================================================
module tb_fetch;
  import cas_pkg::*;
  import cas_fetch_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int STALE_WINDOW = 4;
  localparam int FIRST_BACK_MAX = 2;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst;
  logic core_rst;

  always #5 clk = ~clk;

  logic                      fb_valid;
  fbundle_t                  fb;
  logic                      fb_ready;
  logic                      redirect;
  logic         [ADDR_W-1:0] redirect_pc;
  logic                      redirect_halt;
  loop_commit_t              loop_commit;
  loop_eval_t                loop_eval;
  logic                      loop_sync;
  logic                      mpu_changed;

  cas_mpu_if mpu ();
  cas_regbus_if rb ();
  cas_itcm_host_if host ();

  // With split_regions set, code sits in 64-byte regions that start at odd lines, so a lookup
  // that spans two of them is refused although both allow execution
  bit split_regions = 1'b0;
  assign mpu.allow = !mpu.valid || !split_regions ||
      ((mpu.addr_first + 32'd32) >> 6) == ((mpu.addr_last + 32'd32) >> 6);

  int window_retries;
  int straddle_restarts;
  always @(posedge clk) if (u_dut.restart && u_dut.restart_suppress) straddle_restarts++;
  always @(posedge clk) if (u_dut.u_line.f2_retry) window_retries++;

  cas_fetch u_dut (
      .clk          (clk),
      .rst          (rst),
      .core_rst     (core_rst),
      .fb_valid     (fb_valid),
      .fb           (fb),
      .fb_ready     (fb_ready),
      .redirect     (redirect),
      .redirect_pc  (redirect_pc),
      .redirect_halt(redirect_halt),
      .loop_commit  (loop_commit),
      .loop_eval    (loop_eval),
      .loop_sync    (loop_sync),
      .priv         (1'b1),
      .domain       (3'd0),
      .mpu_changed  (mpu_changed),
      .mpu_fetch    (mpu),
      .loop_rb      (rb),
      .itcm_host    (host)
  );

  // --------------------------------------------------------------------------
  // Test state
  // --------------------------------------------------------------------------
  string    test;
  int       cycle;
  int       errors;
  fetch_ref model;
  prog_gen  gen;
  int       ready_pct;
  int       hold_pct;
  int       irq_pct;
  int       host_writes;
  bit       check_cycles;
  bit       check_straight;
  bit       done;

  int       commits;
  int       mispredicts;
  int       mask_refetches;
  int       irqs;
  int       back_edges;
  int       first_back_edges;
  int       first_back_bubbles;
  int       seq_edges;
  int       rb_reads;
  int       stale_accepts;
  int       mmio_pct;
  int       mmio_writes;
  bit       sync_expected;
  bit       core_sync;

  typedef struct {
    bit       valid;
    fbundle_t b;
    int       accepted;
  } stage_t;

  stage_t             pipe         [3];
  bit                 prev_valid;
  int                 prev_accept;
  bundle_ref          prev_ref;

  int unsigned        written_addr [$];
  bit          [31:0] written_old  [$];
  int                 written_cycle[$];

  function void fail(string msg);
    errors++;
    $display("[ERROR] cycle %0d: %s", cycle, msg);
  endfunction

  // --------------------------------------------------------------------------
  // Host ITCM port
  // --------------------------------------------------------------------------
  task automatic host_access(bit we, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata);
    @(negedge clk);
    host.req   = 1'b1;
    host.we    = we;
    host.addr  = 16'(addr);
    host.wdata = wdata;
    host.wstrb = 4'hF;
    forever begin
      #4;
      if (host.gnt) break;
      @(negedge clk);
    end
    if (we) begin
      model.mem[addr] = wdata;
    end
    @(negedge clk);
    host.req = 1'b0;
    if (!we) begin
      if (!host.rvalid) fail("host read without rvalid the cycle after the grant");
      rdata = host.rdata;
    end
  endtask

  task automatic load_program();
    bit [31:0] data;
    int unsigned keys[$];
    foreach (gen.mem[a]) keys.push_back(a);
    foreach (keys[i]) host_access(1'b1, keys[i], gen.mem[keys[i]], data);
    keys.shuffle();
    for (int i = 0; i < keys.size() && i < 64; i++) begin
      host_access(1'b0, keys[i], 0, data);
      if (data !== gen.mem[keys[i]]) begin
        fail($sformatf("host read %h gave %h, expected %h", keys[i], data, gen.mem[keys[i]]));
      end
    end
  endtask

  // Writes new payloads into vector syllables while the program runs
  task automatic host_writer();
    int unsigned keys[$];
    bit [31:0] data;
    foreach (gen.mem[a]) if (gen.mem[a][30:28] != 3'(CLS_S)) keys.push_back(a);
    for (int i = 0; i < host_writes && !done; i++) begin
      int unsigned a = keys[$urandom_range(keys.size()-1, 0)];
      bit [31:0] old = model.mem[a];
      bit [31:0] value = {old[31:28], 28'($urandom)};
      repeat ($urandom_range(60, 5)) @(negedge clk);
      if (done) break;
      host_access(1'b1, a, value, data);
      written_addr.push_back(a);
      written_old.push_back(old);
      written_cycle.push_back(cycle);
    end
  endtask

  // --------------------------------------------------------------------------
  // Loop page reads, compared with the model
  // --------------------------------------------------------------------------
  task automatic check_loop_read();
    int unsigned offset;
    int n;
    bit [31:0] expect_data;
    bit expect_err;
    offset = $urandom_range(9, 0) * 4;
    n = int'(offset[4]);
    expect_err = offset >= 32;
    case (offset[3:2])
      2'd0: expect_data = model.start[n];
      2'd1: expect_data = model.finish[n];
      2'd2: expect_data = model.count[n];
      default: expect_data = {30'd0, model.elem[n], model.active[n]};
    endcase
    rb.req    = 1'b1;
    rb.we     = 1'b0;
    rb.addr   = {PAGE_LOOP, 12'(offset)};
    rb.wdata  = '0;
    rb.priv   = 1'b0;
    rb.host   = 1'b0;
    rb.commit = 1'b0;
    #1;
    rb_reads++;
    if (!rb.ready) fail("loop page not ready");
    if (rb.err !== expect_err) fail($sformatf("loop page offset %h err %b", offset, rb.err));
    if (!expect_err && rb.rdata !== expect_data) begin
      fail($sformatf("loop page offset %h read %h, model %h", offset, rb.rdata, expect_data));
    end
    rb.req = 1'b0;
  endtask

  // Loop register write by the host or the core; the model takes it at the same edge
  task automatic loop_write();
    int n = $urandom_range(1, 0);
    int register = $urandom_range(3, 0);
    bit by_host = 1'($urandom_range(1, 0));
    bit [31:0] value;
    case (register)
      0: value = model.start[n];
      1: value = model.finish[n];
      2: value = $urandom_range(20, 1);
      default:
      value = {30'd0, 1'($urandom_range(1, 0)), model.active[n] & 1'($urandom_range(1, 0))};
    endcase
    rb.req    = 1'b1;
    rb.we     = 1'b1;
    rb.addr   = {PAGE_LOOP, 12'(16 * n + 4 * register)};
    rb.wdata  = value;
    rb.priv   = by_host;
    rb.host   = by_host;
    rb.commit = 1'b1;
    #1;
    if (!rb.ready || rb.err) fail("loop register write refused");
    case (register)
      0: model.start[n] = value;
      1: model.finish[n] = value;
      2: model.count[n] = value;
      default: begin
        model.active[n] = value[0];
        model.elem[n]   = value[1];
      end
    endcase
    mmio_writes++;
    sync_expected = by_host;
    core_sync = !by_host;
  endtask

  // --------------------------------------------------------------------------
  // Stand-in commit stage
  // --------------------------------------------------------------------------
  function bit stale_ok(int unsigned a, bit [31:0] seen, int accepted);
    for (int i = 0; i < written_addr.size(); i++) begin
      if (written_addr[i] == a && written_old[i] == seen && accepted <= written_cycle[i] + STALE_WINDOW) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic flush_pipe(int unsigned pc);
    redirect    = 1'b1;
    redirect_pc = pc;
    prev_valid  = 0;
  endtask

  task automatic commit_stage();
    fbundle_t b = pipe[2].b;
    bundle_ref r;
    bit ok;
    if (irq_pct > 0 && !model.in_isr && $urandom_range(99, 0) < irq_pct) begin
      model.interrupt();
      irqs++;
      flush_pipe(ISR_BASE);
      return;
    end
    r = model.step(0);
    if (b.pc != r.pc) begin
      fail($sformatf("bundle pc %h, expected %h", b.pc, r.pc));
      flush_pipe(r.pc);
      return;
    end
    if (b.fetch_fault) fail($sformatf("fetch fault at %h", b.pc));
    if (int'(b.nsyl) != r.nsyl || b.no_stop != r.no_stop) begin
      fail($sformatf(
           "bundle %h nsyl %0d no_stop %b, expected %0d %b",
           b.pc,
           b.nsyl,
           b.no_stop,
           r.nsyl,
           r.no_stop
           ));
    end
    for (int k = 0; k < MAX_SYL; k++) begin
      bit [31:0] expect_syl = (k < r.nsyl) ? r.syl[k] : 32'h0;
      if (b.syl[k] !== expect_syl && !stale_ok(b.pc + 4 * k, b.syl[k], pipe[2].accepted)) begin
        fail($sformatf("bundle %h syllable %0d %h, expected %h", b.pc, k, b.syl[k], expect_syl));
      end else if (b.syl[k] !== expect_syl) begin
        stale_accepts++;
      end
    end
    loop_commit    = '0;
    loop_commit.pc = b.pc;
    #1;
    if (loop_eval.tail_mask !== r.tail) begin
      fail($sformatf("loop_eval tail mask %h at %h, model %h", loop_eval.tail_mask, b.pc, r.tail));
    end
    if (b.tail_mask != r.tail) begin
      mask_refetches++;
      flush_pipe(r.pc);
      return;
    end
    r                       = model.step(1);
    loop_commit.valid       = 1'b1;
    loop_commit.fallthrough = r.fallthrough;
    loop_commit.redirect    = r.redirect;
    loop_commit.setup       = r.setup;
    loop_commit.setup_loop  = r.setup_loop;
    loop_commit.setup_elem  = r.setup_elem;
    loop_commit.setup_end   = r.setup_end;
    loop_commit.setup_count = r.setup_count;
    #1;
    if (!r.redirect && loop_eval.next_pc !== r.next_pc) begin
      fail($sformatf("loop_eval next %h after %h, model %h", loop_eval.next_pc, b.pc, r.next_pc));
    end
    commits++;

    // Bubbles on loop-backs and in straight code
    if (prev_valid && prev_ref.loop_back) begin
      int gap = pipe[2].accepted - prev_accept - 1;
      if (prev_ref.first_back) begin
        first_back_edges++;
        first_back_bubbles += gap;
        if (check_cycles && gap > FIRST_BACK_MAX) begin
          fail($sformatf("first loop-back to %h took %0d bubbles", b.pc, gap));
        end
      end else begin
        back_edges++;
        if (check_cycles && gap != 0)
          fail($sformatf("loop-back to %h took %0d bubbles", b.pc, gap));
      end
    end else if (prev_valid && !prev_ref.redirect && !prev_ref.setup) begin
      int gap = pipe[2].accepted - prev_accept - 1;
      seq_edges++;
      if (check_straight && gap != 0) fail($sformatf("bundle %h came %0d cycles late", b.pc, gap));
    end
    prev_valid  = 1;
    prev_accept = pipe[2].accepted;
    prev_ref    = r;

    if (b.pc == gen.end_pc) begin
      done = 1;
    end else if (b.next_pc != r.next_pc) begin
      mispredicts++;
      flush_pipe(r.next_pc);
    end
  endtask

  task automatic run_cycles();
    while (!done) begin
      bit hold;
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail($sformatf(
             "watchdog: program did not finish, model pc %h, fb_valid %b fb.pc %h",
             model.pc,
             fb_valid,
             fb.pc
             ));
        break;
      end
      redirect    = 1'b0;
      loop_commit = '0;
      fb_ready    = 1'b0;
      rb.req      = 1'b0;
      if (loop_sync !== sync_expected)
        fail($sformatf("loop_sync %b, expected %b", loop_sync, sync_expected));
      hold = pipe[2].valid && $urandom_range(99, 0) < hold_pct;
      if (sync_expected || core_sync) begin
        sync_expected = 0;
        core_sync = 0;
        flush_pipe(model.pc);
      end else if (mmio_pct > 0 && $urandom_range(99, 0) < mmio_pct) begin
        loop_write();
        hold = 1;
      end else begin
        check_loop_read();
      end
      if (pipe[2].valid && !hold && !redirect) commit_stage();
      if (redirect || done) begin
        foreach (pipe[i]) pipe[i].valid = 0;
      end else if (!hold) begin
        pipe[2]          = pipe[1];
        pipe[1]          = pipe[0];
        fb_ready         = $urandom_range(99, 0) < ready_pct;
        pipe[0].valid    = fb_valid && fb_ready;
        pipe[0].b        = fb;
        pipe[0].accepted = cycle;
      end
    end
    @(negedge clk);
    redirect      = 1'b1;
    redirect_halt = 1'b1;
    loop_commit   = '0;
    fb_ready      = 1'b0;
    @(negedge clk);
    redirect      = 1'b0;
    redirect_halt = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Programs
  // --------------------------------------------------------------------------
  task automatic build_program();
    case (test)
      "straight": begin
        gen.five_only = 1;
        for (int i = 0; i < 300; i++) gen.bundle(5, 0, 0);
      end
      "nest64": begin
        // Outer loop around a 64-bundle inner loop and three more bundles
        int unsigned outer_at = gen.addr;
        int unsigned inner_at;
        int unsigned inner_end;
        int unsigned outer_end;
        gen.addr += 4;
        inner_at = gen.addr;
        gen.addr += 4;
        for (int i = 0; i < 64; i++) gen.bundle(5, 0, 0);
        inner_end = gen.addr;
        for (int i = 0; i < 3; i++) gen.bundle($urandom_range(5, 1), 0, 0);
        outer_end = gen.addr;
        gen.addr  = outer_at;
        gen.bundle(1, 1, scalar_syl(S_LOOPI, {1'b0, 1'b0, 10'd6, 10'((outer_end - outer_at) / 4)}));
        gen.bundle(1, 1, scalar_syl(S_LOOPI, {1'b1, 1'b0, 10'd3, 10'((inner_end - inner_at) / 4)}));
        gen.addr = outer_end;
      end
      "regcount": begin
        // Element-mode loops with register counts set one bundle before the loop
        int unsigned counts[5] = '{0, 1, 5, 8, 13};
        foreach (counts[i]) begin
          for (int loop_id = 0; loop_id < 2; loop_id++) begin
            int unsigned at;
            gen.sreg[i+1] = counts[i];
            gen.straight();
            at = gen.addr;
            gen.bundle(2, 1, scalar_syl(S_LOOPR, {1'(loop_id), 1'b1, 3'b0, 5'(i + 1), 2'b0, 10'd8}
                       ));
            gen.bundle(3, 0, 0);
            gen.bundle(3, 0, 0);
            if (gen.addr != at + 32) $display("[ERROR] regcount layout");
          end
        end
      end
      "straddle": begin
        // Loop ends inside the last body bundle, so the loop never goes back
        for (int i = 0; i < 12; i++) begin
          int unsigned at;
          int unsigned last;
          int unsigned after;
          gen.straight();
          at = gen.addr;
          gen.addr += 4;
          for (int k = 0; k < 30; k++) gen.bundle($urandom_range(5, 1), 0, 0);
          last = gen.addr;
          gen.bundle($urandom_range(5, 2), 0, 0);
          after = gen.addr;
          gen.addr = at;
          gen.bundle(1, 1, scalar_syl(
                     S_LOOPI, {1'($urandom_range(1, 0)), 1'b0, 10'd3, 10'((last + 4 - at) / 4)}));
          gen.addr = after;
          gen.loop_nest(0, 1, 3, 0);
        end
      end
      "loops": begin
        gen.loop_pct = 40;
        gen.branch_pct = 0;
        gen.large_count = 200;
        for (int i = 0; i < 30; i++) begin
          gen.straight();
          gen.loop_nest(0, 1, 6, $urandom_range(2, 0) == 0);
        end
      end
      default: begin
        for (int i = 0; i < 40; i++) begin
          int c = $urandom_range(9, 0);
          if (c < 3) gen.loop_nest(0, 1, 6, $urandom_range(3, 0) == 0);
          else if (c < 5) gen.branch(0);
          else gen.straight();
        end
      end
    endcase
    gen.finish_program();
    gen.isr();
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    bit [31:0] unused_data;
    if (!$value$plusargs("test=%s", test)) test = "random";
    seed = $urandom;
    model = new(seed);
    gen = new();
    ready_pct = 100;
    hold_pct = 0;
    irq_pct = 0;
    host_writes = 0;
    mmio_pct = 0;
    check_cycles = 0;
    check_straight = 0;
    case (test)
      "straight": begin
        check_straight = 1;
        check_cycles   = 1;
      end
      "nest64": check_cycles = 1;
      "loops": check_cycles = 1;
      "random": begin
        ready_pct = 70;
        hold_pct  = 10;
        irq_pct   = 2;
      end
      "irq": begin
        ready_pct = 80;
        irq_pct   = 6;
      end
      "host": begin
        ready_pct = 100;
        host_writes = 40;
        irq_pct = 1;
      end
      "mmio": begin
        ready_pct = 90;
        mmio_pct  = 3;
      end
      "regcount": check_cycles = 0;
      "straddle": check_cycles = 0;
      "mpu": begin
        ready_pct = 80;
        irq_pct = 2;
        split_regions = 1'b1;
      end
      default: begin
        $display("[ERROR] unknown test %s", test);
        $display("TEST FAILED");
        $finish;
      end
    endcase

    rst = 1'b1;
    core_rst = 1'b1;
    fb_ready = 1'b0;
    redirect = 1'b0;
    redirect_pc = '0;
    redirect_halt = 1'b0;
    loop_commit = '0;
    mpu_changed = 1'b0;
    host.req = 1'b0;
    host.we = 1'b0;
    host.addr = '0;
    host.wdata = '0;
    host.wstrb = '0;
    rb.req = 1'b0;
    rb.we = 1'b0;
    rb.addr = '0;
    rb.wdata = '0;
    rb.priv = 1'b0;
    rb.host = 1'b0;
    rb.commit = 1'b0;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    build_program();
    foreach (gen.sreg[i]) model.sreg[i] = gen.sreg[i];
    load_program();
    @(negedge clk);
    core_rst = 1'b0;
    @(negedge clk);
    model.pc = CODE_BASE;
    redirect = 1'b1;
    redirect_pc = CODE_BASE;
    @(negedge clk);
    redirect = 1'b0;

    fork
      run_cycles();
      host_writer();
    join

    $display(
        "test %s: %0d commits in %0d cycles, %0d mispredicts, %0d mask refetches, %0d interrupts",
        test, commits, cycle, mispredicts, mask_refetches, irqs);
    $display("loop-backs: %0d steady, %0d first with %0d bubbles; %0d sequential edges",
             back_edges, first_back_edges, first_back_bubbles, seq_edges);
    $display("host writes %0d, stale syllables accepted %0d, loop page reads %0d, loop writes %0d",
             written_addr.size(), stale_accepts, rb_reads, mmio_writes);
    if (commits == 0) fail("nothing committed");
    if (test == "straddle") begin
      $display("%0d straddle restarts", straddle_restarts);
      if (straddle_restarts == 0) fail("no bundle straddled a loop end");
    end
    if (test == "mpu") begin
      $display("%0d window retries", window_retries);
      if (window_retries == 0) fail("no window was refused across two regions");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

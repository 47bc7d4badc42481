// ============================================================================
// tb_fetch.sv : fetch unit testbench with a stand-in commit stage
// ============================================================================
module tb_fetch;
  import cas_pkg::*;
  import cas_fetch_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  // Bubbles allowed on the first loop-back of a register-count loop whose count is not yet final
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
  loop_count_t               loop_count;
  logic                      mpu_changed;
  logic         [       4:0] count_reg;
  logic         [      31:0] count_value;
  logic                      count_final;

  // Register file seen by the count read of AL; the program never writes it, so a count is final
  // whenever the bench says so (+final=percent of cycles)
  logic         [      31:0] bench_sreg  [SREG_VALUES];
  int                        final_pct;
  assign count_value = bench_sreg[count_reg];

  cas_mpu_if mpu ();
  cas_regbus_if rb ();
  cas_itcm_host_if host ();

  // The cache stays disabled on this bench, which fetches from the ITCM only
  cas_refill_if refill ();
  icache_ctl_t  icache_ctl;
  icache_sts_t  icache_sts;

  assign icache_ctl     = '0;
  assign refill.ar_ready = 1'b0;
  assign refill.r_valid = 1'b0;
  assign refill.r_data  = '0;
  assign refill.r_last  = 1'b0;
  assign refill.r_err   = 1'b0;

  // With split_regions set, code sits in 64-byte regions that start at odd lines, so a lookup
  // that spans two of them is refused although both allow execution
  bit split_regions = 1'b0;
  bit deny_region = 1'b0;
  assign mpu.allow = !mpu.valid || ((!split_regions ||
      ((mpu.addr_first + 32'd32) >> 6) == ((mpu.addr_last + 32'd32) >> 6)) &&
      !(deny_region && mpu.addr_last >= DENY_BASE && mpu.addr_first < DENY_BASE + DENY_SIZE));

  int window_retries;
  int straddle_restarts;
  always @(posedge clk) if (u_dut.restart && u_dut.restart_suppress) straddle_restarts++;
  always @(posedge clk) if (u_dut.u_line.f2_retry) window_retries++;

  // --------------------------------------------------------------------------
  // Loop buffer monitors
  // --------------------------------------------------------------------------
  int edge_count;
  int fb_load_edge;
  bit fb_from_lbuf;
  int replayed;
  int replay_entries;
  int captures;
  int replay_reads;
  int prefetch_reads;
  int writes_in_replay;
  int writes_in_capture;
  int unsigned captured_starts[$];

  always @(posedge clk) begin
    edge_count++;
    if (u_dut.emit) begin
      fb_load_edge = edge_count;
      fb_from_lbuf = u_dut.replay;
      if (u_dut.replay) replayed++;
    end
    if (u_dut.lbuf_load_head && !u_dut.replay) replay_entries++;
    if (u_dut.u_lbuf.finishing) begin
      captures++;
      captured_starts.push_back(u_dut.lbuf_start);
    end else if (u_dut.u_lbuf.start && u_dut.u_lbuf.closing) begin
      captures++;
      captured_starts.push_back(u_dut.u_lbuf.start_reg.start_pc);
    end
    if (!core_rst && u_dut.fetch_gnt && u_dut.replay && !u_dut.prefetched) replay_reads++;
    if (!core_rst && u_dut.fetch_gnt && u_dut.replay && u_dut.prefetched) prefetch_reads++;
    if (u_dut.host_write) begin
      if (u_dut.replay) writes_in_replay++;
      if (u_dut.lbuf_capturing) writes_in_capture++;
      for (int i = 0; i < written_edge.size(); i++) begin
        if (written_edge[i] < 0) written_edge[i] = edge_count;
      end
    end
  end

  // Cycle trace of the fetch pipeline, with +fetch_trace
  bit fetch_trace;
  initial fetch_trace = $test$plusargs("fetch_trace");
  always @(posedge clk) begin
    if (fetch_trace && !core_rst) begin
      $display("%0d: F1 %b %h w%b | F2 %b %h | q %0d | AL %b %h -> %h restart %b %h trim %b skip %b | zero %b %h",
               cycle, u_dut.u_line.fetch_go, u_dut.u_line.pc, u_dut.u_line.window, u_dut.u_line.f2_valid,
               u_dut.u_line.f2_pc, u_dut.queue_count, u_dut.emit, u_dut.src_pc, u_dut.next_pc,
               u_dut.restart, u_dut.restart_pc, u_dut.trim, u_dut.skip, u_dut.zero_jump,
               u_dut.zero_to);
    end
  end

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
      .loop_count   (loop_count),
      .count_reg    (count_reg),
      .count_value  (count_value),
      .count_final  (count_final),
      .priv         (1'b1),
      .domain       (3'd0),
      .mpu_changed  (mpu_changed),
      .mpu_fetch    (mpu),
      .loop_rb      (rb),
      .itcm_host    (host),
      .icache_ctl   (icache_ctl),
      .icache_sts   (icache_sts),
      .refill       (refill)
  );

  // --------------------------------------------------------------------------
  // Test state
  // --------------------------------------------------------------------------
  string       test;
  int          cycle;
  int          errors;
  fetch_ref    model;
  prog_gen     gen;
  int          ready_pct;
  int          hold_pct;
  int          irq_pct;
  int          host_writes;
  bit          check_cycles;
  bit          check_straight;
  bit          done;

  int          commits;
  int          mispredicts;
  int          mask_refetches;
  int          irqs;
  int          back_edges;
  int          first_back_edges;
  int          first_back_bubbles;
  int          short_exits;
  int          first_accept;
  int          last_accept;
  int          short_exit_bubbles;
  int          seq_edges;
  int          rb_reads;
  int          stale_accepts;
  int          mmio_pct;
  int          mmio_writes;
  bit          sync_expected;
  bit          core_sync;
  int          halt_pct;
  int          halt_left;
  int          halts;
  int          core_resets;
  int          core_reset_max;
  int          faults;
  int          reset_left;
  bit          reset_resume;
  int          lbuf_backs;
  int          exits;
  int          exit_bubbles;
  int          irq_in_replay;
  int          irq_in_capture;
  int unsigned fit_start;
  int unsigned over_start;
  int unsigned fault_recover      [int unsigned];

  // Loop cost grid: each case runs from its setup bundle to the first bundle after the loop
  localparam int GRID_COUNTS = 8;
  localparam int GRID_BODIES = 10;
  localparam int GRID_LARGE = 40;
  localparam int GRID_LATE_MAX = 6;
  localparam int GRID_TRIPS[GRID_COUNTS] = '{0, 1, 2, 3, 4, 8, 9, GRID_LARGE};
  localparam int GRID_LENGTHS[GRID_BODIES] = '{1, 2, 3, 4, 7, 8, 9, 31, 63, 64};

  typedef struct {
    int unsigned setup_pc;
    int unsigned after_pc;
    int          trips;
    int          body;
    int          variant;
    string       label;
  } grid_case_t;

  grid_case_t grid_cases[$];
  string      grid_shape;
  bit         grid_itcm;
  bit         grid_trace;
  int         grid_index;
  int         grid_pass;
  bit         grid_open;
  int         grid_from;
  int         grid_commits;
  int         grid_failed;
  int         grid_cost[int][GRID_COUNTS][GRID_BODIES];

  // Committed stream of the first pass of the ab test
  typedef struct {
    int unsigned pc;
    int unsigned next_pc;
    bit [7:0]    tail;
    bit [MAX_SYL-1:0][31:0] syl;
  } stream_t;
  stream_t stream     [$];
  bit      ab_compare;
  int      ab_index;

  typedef struct {
    bit       valid;
    fbundle_t b;
    int       accepted;
    int       loaded;
    bit       from_lbuf;
  } stage_t;

  stage_t             pipe           [3];
  bit                 prev_valid;
  int                 prev_accept;
  bundle_ref          prev_ref;
  bit                 prev_from_lbuf;

  int unsigned        written_addr   [$];
  bit          [31:0] written_old    [$];
  int                 written_cycle  [$];
  int                 written_edge   [$];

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
      // Short gaps make a write land in the capture that follows the previous one
      if ($urandom_range(1, 0) == 0) repeat ($urandom_range(60, 5)) @(negedge clk);
      else repeat ($urandom_range(25, 3)) @(negedge clk);
      if (done) break;
      host_access(1'b1, a, value, data);
      written_addr.push_back(a);
      written_old.push_back(old);
      written_cycle.push_back(cycle);
      written_edge.push_back(-1);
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
  // A bundle loaded into the fetch output register at or before the edge that merged a host
  // write may hold the old word; every bundle loaded after that edge holds the new one
  function bit stale_ok(int unsigned a, bit [31:0] seen, int loaded);
    for (int i = 0; i < written_addr.size(); i++) begin
      if (written_addr[i] == a && written_old[i] == seen &&
          (written_edge[i] < 0 || loaded <= written_edge[i])) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Decode forwards the register count of a LOOPR as the bundle leaves EX1 (pipe[0])
  function automatic loop_count_t count_forward(stage_t stage);
    loop_count_t fwd = '0;
    if (!stage.valid || stage.b.fetch_fault) return fwd;
    for (int k = 0; k < MAX_SYL; k++) begin
      bit [31:0] syl = stage.b.syl[k];
      if (k < int'(stage.b.nsyl) && syl[30:28] == 3'(CLS_S) && syl[27:22] == S_LOOPR) begin
        fwd.valid = 1'b1;
        fwd.loop  = syl[21];
        fwd.count = model.sreg[syl[16:12]];
      end
    end
    return fwd;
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
      if (u_dut.replay) irq_in_replay++;
      if (u_dut.lbuf_capturing) irq_in_capture++;
      flush_pipe(ISR_BASE);
      return;
    end
    r = model.step(0);
    if (b.pc != r.pc) begin
      fail($sformatf("bundle pc %h, expected %h", b.pc, r.pc));
      flush_pipe(r.pc);
      return;
    end
    if (r.fault) begin
      if (!b.fetch_fault) fail($sformatf("bundle %h from a denied line without fetch fault", b.pc));
      faults++;
      if (!fault_recover.exists(b.pc)) fail($sformatf("unplanned fault at %h", b.pc));
      model.pc = fault_recover[b.pc];
      flush_pipe(model.pc);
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
      if (b.syl[k] !== expect_syl && !stale_ok(b.pc + 4 * k, b.syl[k], pipe[2].loaded)) begin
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
    if (commits == 0) first_accept = pipe[2].accepted;
    last_accept = pipe[2].accepted;
    commits++;

    // Loop cost, cycles from the setup to the first bundle after the loop less the bundles
    if (grid_index < grid_cases.size()) begin
      grid_case_t g = grid_cases[grid_index];
      if (!grid_open && b.pc == g.setup_pc) begin
        grid_open    = 1;
        grid_from    = pipe[2].accepted;
        grid_commits = commits;
      end else if (grid_open && b.pc == g.after_pc) begin
        int cycles = pipe[2].accepted - grid_from;
        int bundles = commits - grid_commits;
        int cost = cycles - bundles;
        int allowed = 0;
        int row = -1;
        int column = -1;
        foreach (GRID_TRIPS[i]) if (GRID_TRIPS[i] == g.trips) row = i;
        foreach (GRID_LENGTHS[i]) if (GRID_LENGTHS[i] == g.body) column = i;
        if (grid_pass == 0 || cost > grid_cost[g.variant][row][column]) begin
          grid_cost[g.variant][row][column] = cost;
        end
        $display("grid %s %s: trips %0d body %0d, pass %0d, %0d bundles in %0d cycles, overhead %0d",
                 grid_shape, g.label, g.trips, g.body, grid_pass + 1, bundles, cycles, cost);
        // A count held back from AL is known two cycles late, which may cost a loop of three trips
        // or fewer a misprediction or a tail-mask refetch
        if (final_pct == 0 && grid_shape == "register" && g.trips < 4) allowed = GRID_LATE_MAX;
        if (cost > allowed || cost < 0) begin
          grid_failed++;
          fail($sformatf("grid %s %s trips %0d body %0d pass %0d: overhead %0d cycles", grid_shape,
                         g.label, g.trips, g.body, grid_pass + 1, cost));
        end
        grid_open = 0;
        grid_pass++;
        if (grid_pass == 2) begin
          grid_pass = 0;
          grid_index++;
        end
      end
    end

    // Stream of the first ab pass, compared in the second
    if (test == "ab") begin
      stream_t e;
      e.pc = b.pc;
      e.next_pc = b.next_pc;
      e.tail = b.tail_mask;
      e.syl = b.syl;
      if (!ab_compare) begin
        stream.push_back(e);
      end else if (ab_index >= stream.size()) begin
        fail($sformatf("ab: bundle %h beyond the first pass stream", b.pc));
      end else begin
        if (stream[ab_index] != e) begin
          fail($sformatf(
               "ab: bundle %0d at %h next %h mask %h, without buffer %h next %h mask %h",
               ab_index,
               e.pc,
               e.next_pc,
               e.tail,
               stream[ab_index].pc,
               stream[ab_index].next_pc,
               stream[ab_index].tail
               ));
        end
        ab_index++;
      end
    end

    // Bubbles on loop-backs and in straight code
    if (prev_valid && prev_ref.short_exit) begin
      int gap = pipe[2].accepted - prev_accept - 1;
      short_exits++;
      short_exit_bubbles += gap;
      if (check_cycles && gap > FIRST_BACK_MAX) begin
        fail($sformatf("exit of a short register-count loop to %h took %0d bubbles", b.pc, gap));
      end
    end else if (prev_valid && prev_ref.loop_back && pipe[2].from_lbuf) begin
      int gap = pipe[2].accepted - prev_accept - 1;
      lbuf_backs++;
      if (check_cycles && gap != 0) begin
        fail($sformatf("buffered loop-back to %h took %0d bubbles", b.pc, gap));
      end
    end else if (prev_valid && prev_ref.loop_back) begin
      int gap = pipe[2].accepted - prev_accept - 1;
      if (prev_ref.first_back) begin
        first_back_edges++;
        first_back_bubbles += gap;
        if (check_cycles && gap > (prev_ref.pending_back ? FIRST_BACK_MAX : 0)) begin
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
      if (prev_from_lbuf && !pipe[2].from_lbuf) begin
        exits++;
        exit_bubbles += gap;
      end
      if (check_straight && gap != 0) fail($sformatf("bundle %h came %0d cycles late", b.pc, gap));
    end
    if (grid_trace && prev_valid && pipe[2].accepted - prev_accept > 1) begin
      $display("gap %0d before %h after %h (back %b first %b redirect %b setup %b lbuf %b)",
               pipe[2].accepted - prev_accept - 1, b.pc, prev_ref.pc, prev_ref.loop_back,
               prev_ref.first_back, prev_ref.redirect, prev_ref.setup, pipe[2].from_lbuf);
    end
    prev_valid     = 1;
    prev_accept    = pipe[2].accepted;
    prev_ref       = r;
    prev_from_lbuf = pipe[2].from_lbuf;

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
      redirect      = 1'b0;
      redirect_halt = 1'b0;
      loop_commit   = '0;
      fb_ready      = 1'b0;
      rb.req        = 1'b0;
      loop_count    = '0;
      count_final   = $urandom_range(99, 0) < final_pct;

      // Halt in mid-run: nothing delivered and no ITCM read until the resume
      if (halt_left > 0) begin
        if (fb_valid) fail("bundle delivered while halted");
        if (u_dut.fetch_gnt) fail("ITCM read while halted");
        halt_left--;
        if (halt_left == 0) flush_pipe(model.pc);
        continue;
      end
      if (halt_pct > 0 && $urandom_range(999, 0) < halt_pct) begin
        flush_pipe(model.pc);
        redirect_halt = 1'b1;
        halt_left = $urandom_range(8, 2);
        halts++;
        foreach (pipe[i]) pipe[i].valid = 0;
        continue;
      end

      // Core reset in mid-run: the program restarts with reset loop state
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) core_rst = 1'b0;
        continue;
      end
      if (reset_resume) begin
        reset_resume = 0;
        if (fb_valid || u_dut.lbuf_complete || u_dut.lbuf_capturing || u_dut.replay) begin
          fail("fetch or loop buffer state left after a core reset");
        end
        if (u_dut.arch_loops != '0) fail("loop registers not cleared by a core reset");
        flush_pipe(CODE_BASE);
        continue;
      end
      if (core_resets < core_reset_max && $urandom_range(999, 0) < 15) begin
        core_rst = 1'b1;
        reset_left = $urandom_range(4, 1);
        reset_resume = 1;
        core_resets++;
        model.reset();
        model.pc = CODE_BASE;
        prev_valid = 0;
        sync_expected = 0;
        core_sync = 0;
        foreach (pipe[i]) pipe[i].valid = 0;
        continue;
      end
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
        loop_count        = count_forward(pipe[0]);
        pipe[2]           = pipe[1];
        pipe[1]           = pipe[0];
        fb_ready          = $urandom_range(99, 0) < ready_pct;
        pipe[0].valid     = fb_valid && fb_ready;
        pipe[0].b         = fb;
        pipe[0].accepted  = cycle;
        pipe[0].loaded    = fb_load_edge;
        pipe[0].from_lbuf = fb_from_lbuf;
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
      "regcount_long": begin
        // Register counts of more trips than fetch takes on a pending count, so that every
        // loop-back, exit and tail mask must be predicted
        for (int i = 0; i < 24; i++) begin
          bit el = 1'(i % 2);
          int body = (i < 8) ? 1 + i / 2 : $urandom_range(70, 1);
          int unsigned trips = $urandom_range(20, cas_fetch_pkg::PENDING_BACKS + 1);
          int unsigned cnt = el ? 8 * trips - $urandom_range(7, 0) : trips;
          gen.straight();
          gen.register_nest($urandom_range(3, 2), el, i + 1, cnt, body);
        end
      end
      "regcount_short": begin
        // Register counts of up to four trips on bodies of one or two bundles, so that fetch goes
        // round more often than the count allows before the count arrives
        for (int i = 0; i < 30; i++) begin
          bit el = 1'(i % 2);
          int unsigned trips = $urandom_range(4, 0);
          int unsigned cnt = (el && trips != 0) ? 8 * trips - $urandom_range(7, 0) : trips;
          gen.straight();
          if (i % 3 == 0) gen.register_nest($urandom_range(3, 2), el, i + 1, cnt, 1 + i % 2);
          else gen.register_loop(1'(i % 2), el, i + 1, cnt, 1 + i % 2);
        end
      end
      "regcount_one": begin
        // Three passes of a one-bundle element loop of 29 elements, four trips with a tail
        gen.straight();
        gen.register_nest(3, 1'b1, 1, 29, 1);
        gen.straight();
      end
      "outside": begin
        // Jumps below the ITCM, past its end, and to a bundle that runs over its end
        int unsigned itcm_end = ITCM_BASE + ITCM_SIZE;
        int unsigned targets[3] = '{CODE_BASE - 32'h20, itcm_end, itcm_end - 8};
        foreach (targets[t]) begin
          int unsigned at;
          for (int i = 0; i < 6; i++) begin
            if ($urandom_range(3, 0) == 0) gen.loop_nest(0, 1, 4, 0);
            else gen.straight();
          end
          at = gen.addr;
          gen.bundle(1, 1, scalar_syl(S_J, 22'((targets[t] - at) / 4)));
          fault_recover[targets[t]] = gen.addr;
        end
        for (int k = 0; k < 2; k++) begin
          bit [31:0] s = other_syl(3'd1, 28'($urandom));
          s[31] = 1'b0;
          gen.mem[itcm_end-8+4*k] = s;
        end
      end
      "reverse_nest": begin
        for (int i = 0; i < 12; i++) begin
          gen.straight();
          gen.reverse_nest($urandom_range(6, 3), $urandom_range(5, 2), $urandom_range(4, 1));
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
      "lbuf", "ab": begin
        int unsigned counts[6] = '{1, 2, 3, 7, 40, 300};
        int bodies[4] = '{1, 2, 5, 17};
        foreach (counts[i]) begin
          foreach (bodies[k]) begin
            gen.straight();
            gen.simple_loop(1'(k % 2), counts[i], bodies[k]);
          end
        end
        gen.straight();
        fit_start = gen.addr + 4;
        gen.simple_loop(1'b1, 4, 64);
        gen.straight();
        over_start = gen.addr + 4;
        gen.simple_loop(1'b0, 3, 65);
        gen.nest(3, 5, 6);
        gen.nest(2, 30, 64);
        gen.nest(4, 1, 2);
        for (int i = 0; i < 10; i++) begin
          gen.straight();
          gen.loop_nest(0, 1, 6, $urandom_range(2, 0) == 0);
        end
      end
      "grid": begin
        // Variants: 0 and 1 differ by shape, a straight bundle or two separates the cases
        int variants = (grid_shape == "single") ? 1 : 2;
        for (int v = 0; v < variants; v++) begin
          foreach (GRID_TRIPS[i]) begin
            foreach (GRID_LENGTHS[k]) begin
              grid_case_t g;
              int trips = GRID_TRIPS[i];
              int body = GRID_LENGTHS[k];
              int unsigned elements = 8 * trips;
              bit leading = 1'($urandom_range(1, 0));
              repeat ($urandom_range(2, 1)) gen.straight();
              g.setup_pc = gen.addr;
              g.trips    = trips;
              g.body     = body;
              g.variant  = v;
              case (grid_shape)
                "single": begin
                  bit loop_id = 1'($urandom_range(1, 0));
                  g.label = $sformatf("loop %0d", loop_id);
                  gen.grid_loop(loop_id, 1'b0, trips, body);
                end
                "register": begin
                  bit loop_id = 1'($urandom_range(1, 0));
                  int unsigned count = trips;
                  if (v == 1) count = (trips != 0) ? elements - i % 7 - 1 : 0;
                  g.label = $sformatf("loop %0d, register %0d, count %0d%s", loop_id, i + 1, count,
                                      (v == 1) ? " elements" : "");
                  gen.register_loop(loop_id, 1'(v), i + 1 + 8 * v, count, body);
                end
                "elem": begin
                  if (v == 1 && trips != 0) elements -= $urandom_range(7, 1);
                  g.label = $sformatf("%0d elements", elements);
                  gen.grid_loop(1'($urandom_range(1, 0)), 1'b1, elements, body);
                end
                "nest": begin
                  int unsigned outer = $urandom_range(3, 2);
                  g.label = $sformatf("%s, outer %0d%s", (v == 0) ? "same end" : "apart", outer,
                                      leading ? ", bundle before" : "");
                  gen.grid_nest(outer, 1'b0, trips, body, leading, v == 1);
                end
                default: begin
                  int unsigned outer = $urandom_range(3, 2);
                  g.label = $sformatf("%s, outer %0d, %0d elements", (v == 0) ? "same end" : "apart",
                                      outer, elements - ((trips != 0) ? 3 : 0));
                  gen.grid_nest(outer, 1'b1, elements - ((trips != 0) ? 3 : 0), body, leading,
                                v == 1);
                end
              endcase
              // A hinted branch runs the case a second time, straight after a restart at the setup
              g.after_pc = gen.addr;
              gen.straight();
              begin
                int unsigned at = gen.addr;
                gen.bundle(gen.length(), 1, scalar_syl(S_BEQ | S_BR_HINT,
                                                       {10'($urandom), 12'((g.setup_pc - at) / 4)}));
                model.repeats[at] = 1;
              end
              grid_cases.push_back(g);
            end
          end
        end
        gen.straight();
        if (gen.addr >= DENY_BASE) $display("[ERROR] grid program reaches %h", gen.addr);
      end
      "lbuf_irq": begin
        for (int i = 0; i < 12; i++) begin
          gen.straight();
          gen.simple_loop(1'b0, $urandom_range(300, 20), $urandom_range(30, 1));
        end
      end
      "lbuf_host": begin
        for (int i = 0; i < 10; i++) begin
          gen.straight();
          gen.simple_loop(1'b0, $urandom_range(200, 30), $urandom_range(20, 2));
        end
      end
      "fault": begin
        // Jumps to bundles in or reaching into a line without execute permission
        int unsigned targets[4] = '{
            DENY_BASE - 8,
            DENY_BASE + 32'h20,
            DENY_BASE + 32'h34,
            DENY_BASE + 32'h48
        };
        foreach (targets[t]) begin
          int unsigned at;
          int unsigned saved;
          for (int i = 0; i < 6; i++) begin
            if ($urandom_range(3, 0) == 0) gen.loop_nest(0, 1, 4, 0);
            else gen.straight();
          end
          at = gen.addr;
          gen.bundle(1, 1, scalar_syl(S_J, 22'((targets[t] - at) / 4)));
          fault_recover[targets[t]] = gen.addr;
          saved = gen.addr;
          gen.addr = targets[t];
          gen.bundle(5, 0, 0);
          gen.addr = saved;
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
    gen.isr(test == "lbuf_irq");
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
    halt_pct = 0;
    core_reset_max = 0;
    case (test)
      "straight": begin
        check_straight = 1;
        check_cycles   = 1;
      end
      "nest64":         check_cycles = 1;
      "lbuf":           check_cycles = 1;
      "ab":             check_cycles = 1;
      "lbuf_irq": begin
        ready_pct = 90;
        irq_pct   = 3;
      end
      "lbuf_host": begin
        host_writes = 80;
      end
      "fault": begin
        ready_pct   = 90;
        deny_region = 1'b1;
        model.deny  = 1'b1;
      end
      "halt": begin
        ready_pct = 80;
        irq_pct   = 1;
        halt_pct  = 8;
      end
      "corerst": begin
        ready_pct      = 90;
        core_reset_max = 3;
      end
      "grid": begin
        if (!$value$plusargs("shape=%s", grid_shape)) grid_shape = "single";
        grid_itcm = $test$plusargs("itcm");
        grid_trace = $test$plusargs("grid_trace");
      end
      "loops":          check_cycles = 1;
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
      "regcount":       check_cycles = 0;
      "regcount_long":  check_cycles = 1;
      "regcount_one":   check_cycles = 1;
      "regcount_short": check_cycles = 1;
      "reverse_nest":   check_cycles = 1;
      "outside":        ready_pct = 90;
      "straddle":       check_cycles = 0;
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

    if (!$value$plusargs("final=%d", final_pct)) final_pct = 0;
    count_final = 1'b0;
    rst = 1'b1;
    core_rst = 1'b1;
    fb_ready = 1'b0;
    redirect = 1'b0;
    redirect_pc = '0;
    redirect_halt = 1'b0;
    loop_commit = '0;
    loop_count = '0;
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
    foreach (gen.sreg[i]) bench_sreg[i] = gen.sreg[i];
    load_program();
    @(negedge clk);
    core_rst = 1'b0;
    @(negedge clk);
    model.pc = CODE_BASE;
    redirect = 1'b1;
    redirect_pc = CODE_BASE;
    @(negedge clk);
    redirect = 1'b0;

    // The reverse nest is fetched from the ITCM only, so every loop-back is the line fetcher's
    if (test == "ab" || test == "reverse_nest" || (test == "grid" && grid_itcm)) begin
      force u_dut.u_lbuf.start = 1'b0;
    end
    fork
      run_cycles();
      host_writer();
    join

    // Second ab pass with the buffer, compared with the first
    if (test == "ab") begin
      $display("ab: first pass without buffer, %0d bundles, %0d captures", stream.size(), captures);
      if (captures != 0 || replayed != 0) fail("ab: buffer used in the first pass");
      release u_dut.u_lbuf.start;
      core_rst = 1'b1;
      repeat (3) @(negedge clk);
      core_rst = 1'b0;
      @(negedge clk);
      model.reset();
      model.pc = CODE_BASE;
      done = 0;
      prev_valid = 0;
      foreach (pipe[i]) pipe[i].valid = 0;
      ab_compare = 1;
      redirect = 1'b1;
      redirect_pc = CODE_BASE;
      @(negedge clk);
      redirect = 1'b0;
      run_cycles();
      if (ab_index != stream.size()) begin
        fail($sformatf("ab: %0d bundles with buffer, %0d without", ab_index, stream.size()));
      end
      $display("ab: second pass with buffer, %0d bundles compared, %0d replayed", ab_index,
               replayed);
    end

    $display(
        "test %s: %0d commits in %0d cycles, %0d mispredicts, %0d mask refetches, %0d interrupts",
        test, commits, cycle, mispredicts, mask_refetches, irqs);
    $display("loop-backs: %0d steady, %0d first with %0d bubbles; %0d sequential edges",
             back_edges, first_back_edges, first_back_bubbles, seq_edges);
    $display("exits of short register-count loops: %0d with %0d bubbles", short_exits,
             short_exit_bubbles);
    $display("host writes %0d, stale syllables accepted %0d, loop page reads %0d, loop writes %0d",
             written_addr.size(), stale_accepts, rb_reads, mmio_writes);
    $display("loop buffer: %0d captures, %0d replay entries, %0d bundles replayed", captures,
             replay_entries, replayed);
    $display("loop buffer: %0d buffered loop-backs, %0d exits with %0d bubbles", lbuf_backs, exits,
             exit_bubbles);
    $display("loop buffer: ITCM reads in replay %0d, exit prefetch reads %0d", replay_reads,
             prefetch_reads);
    $display("interrupts in replay %0d, in capture %0d; host writes in replay %0d, in capture %0d",
             irq_in_replay, irq_in_capture, writes_in_replay, writes_in_capture);
    $display("faults %0d, halts %0d, core resets %0d", faults, halts, core_resets);
    if (commits == 0) fail("nothing committed");
    if (replay_reads != 0) fail("ITCM read while replaying from the loop buffer");
    if (test == "lbuf" || test == "ab") begin
      bit fit_seen = 0;
      bit over_seen = 0;
      foreach (captured_starts[i]) begin
        if (captured_starts[i] == fit_start) fit_seen = 1;
        if (captured_starts[i] == over_start) over_seen = 1;
      end
      if (!fit_seen) fail($sformatf("64-bundle loop at %h not captured", fit_start));
      if (over_seen) fail($sformatf("65-bundle loop at %h captured", over_start));
      if (lbuf_backs == 0) fail("no loop-back from the buffer");
    end
    if (test == "lbuf_irq" && (irq_in_replay == 0 || irq_in_capture == 0)) begin
      fail("no interrupt in replay or in capture");
    end
    if (test == "lbuf_host" && (writes_in_replay == 0 || writes_in_capture == 0)) begin
      fail("no host write in replay or in capture");
    end
    if ((test == "regcount_long" || test == "regcount_one") &&
        (mispredicts != 0 || mask_refetches != 0)) begin
      fail($sformatf(
           "%0d mispredicts and %0d mask refetches on register-count loops",
           mispredicts,
           mask_refetches
           ));
    end
    if (test == "regcount_one" && last_accept - first_accept != commits - 1) begin
      fail($sformatf("%0d bundles accepted over %0d cycles", commits, last_accept - first_accept + 1
           ));
    end
    if (test == "grid") begin
      $display("grid %s from %s: overhead by trip count (rows %p) and body (columns %p)",
               grid_shape, grid_itcm ? "ITCM" : "ITCM and loop buffer", GRID_TRIPS, GRID_LENGTHS);
      foreach (grid_cost[v]) begin
        foreach (GRID_TRIPS[i]) begin
          string line;
          line = $sformatf("grid variant %0d trips %3d:", v, GRID_TRIPS[i]);
          foreach (GRID_LENGTHS[k]) line = {line, $sformatf(" %3d", grid_cost[v][i][k])};
          $display("%s", line);
        end
      end
      $display("grid %s: %0d of %0d passes over their bound, %0d mispredicts, %0d mask refetches",
               grid_shape, grid_failed, 2 * grid_cases.size(), mispredicts, mask_refetches);
      if (grid_index != grid_cases.size()) begin
        fail($sformatf("grid: %0d of %0d cases measured", grid_index, grid_cases.size()));
      end
      if (!grid_itcm && lbuf_backs == 0) fail("grid: no loop-back from the buffer");
      if (grid_itcm && replayed != 0) fail("grid: buffer used with the buffer off");
    end
    if (test == "outside" && faults != 3) fail($sformatf("%0d fetch faults, 3 planned", faults));
    if (test == "fault" && faults != 4) fail($sformatf("%0d fetch faults, 4 planned", faults));
    if (test == "halt" && halts == 0) fail("no halt");
    if (test == "corerst" && core_resets == 0) fail("no core reset");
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

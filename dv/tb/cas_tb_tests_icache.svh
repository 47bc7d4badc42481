// ============================================================================
// cas_tb_tests_icache.svh : code in system memory through the cache
// ============================================================================
// Every run keeps the scoreboard on, so the ISA model judges each bundle of
// the external code. Timing is judged from the commit stamps of the loop
// tests and from the line fetcher's probes.
class cas_icache_tests extends cas_ecc_tests;
  localparam logic [31:0] CODE_EXT = 32'h8000_0000;
  localparam int REFILL_LATENCY = 10;

  // Demand miss watch, shared with the thread that watches the probes
  longint miss_start[logic [26:0]];
  longint miss_delay[logic [26:0]];
  longint miss_worst;
  int     miss_count;
  bit     miss_watch;
  bit     miss_trace;

  function new(cas_env env, int seed);
    super.new(env, seed);
  endfunction

  // A single line waited for, from the cycle a hit would have reached F2, to
  // the cycle its window is taken into the queue. A redirect or restart of the
  // line fetcher drops the wait, and the line is then read at the program's pace.
  task automatic watch_misses();
    while (miss_watch) begin
      @(negedge env.ctl.clk);
      if (miss_trace && (env.ctl.fetch_wait || env.ctl.fetch_push))
        $display(
            "icache_miss: cycle %0d (memory %0d) wait %b on %08h lines %b, push %b of %08h",
            env.ctl.cycle,
            env.sysmem.cycle,
            env.ctl.fetch_wait,
            {
              env.ctl.fetch_wait_line, 5'd0
            },
            env.ctl.fetch_wait_lines,
            env.ctl.fetch_push,
            {
              env.ctl.fetch_push_line, 5'd0
            }
        );
      if (env.ctl.fetch_flush) miss_start.delete();
      if (env.ctl.fetch_wait && env.ctl.fetch_wait_lines != 2'b11 && !miss_start.exists(
              env.ctl.fetch_wait_line
          ))
        miss_start[env.ctl.fetch_wait_line] = env.ctl.cycle;
      if (env.ctl.fetch_push && miss_start.exists(env.ctl.fetch_push_line)) begin
        longint delay = env.ctl.cycle - miss_start[env.ctl.fetch_push_line];
        $display("icache_miss: line %08h waited from cycle %0d, %0d cycles", {
                 env.ctl.fetch_push_line, 5'd0}, miss_start[env.ctl.fetch_push_line], delay);
        if (delay > miss_worst) miss_worst = delay;
        miss_delay[env.ctl.fetch_push_line] = delay;
        miss_count++;
        miss_start.delete(env.ctl.fetch_push_line);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // MPU set-up and refill watch of the tests of external code
  // --------------------------------------------------------------------------
  // Region 0 is the ITCM, 1 the DTCM (the host reads it back in domain 0 at
  // the end), 2 the external code, with the supervisor permissions given,
  // and 3 the control region.
  function void ext_regions(cas_prog prog, logic [31:0] base, logic [31:0] limit,
                            logic [2:0] sup);
    mpu_region(prog, 0, cas_pkg::ITCM_BASE, cas_pkg::ITCM_BASE + 32'hFFC0, 3'b101, 24'd0);
    mpu_region(prog, 1, 32'h0, cas_pkg::DTCM_SIZE_N - 32'h40, 3'b011, 24'o00000003);
    mpu_region(prog, 2, base, limit, sup, 24'd0);
    mpu_region(prog, 3, cas_pkg::CTRL_BASE, cas_pkg::CTRL_BASE + 32'hFFC0, 3'b011, 24'd0);
  endfunction

  // Sets MPU_CTRL.ENABLE
  function void mpu_enable(cas_prog prog);
    prog.li(R_ADDR, env.MPU);
    prog.one(cas_enc::u("MOVI", 20, 1));
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
  endfunction

  // Waits up to 20,000 cycles for the memory model to take a refill of the
  // line, and notes whether the core has left its halt meanwhile
  task automatic wait_refill(logic [26:0] line, inout bit left_halt, output bit taken);
    taken = 0;
    for (int wait_cycles = 0; wait_cycles < 20000 && !taken; wait_cycles++) begin
      @(negedge env.ctl.clk);
      if (!env.ctl.halted) left_halt = 1;
      foreach (env.sysmem.refills[index]) if (env.sysmem.refills[index].addr[31:5] == line) taken = 1;
    end
  endtask

  // --------------------------------------------------------------------------
  // Program of loops, the same words at any base
  // --------------------------------------------------------------------------
  // The program is kept under 8 KiB, so a warm cache holds all of it.
  function cas_prog loop_program(logic [31:0] base);
    cas_prog prog = new(base);
    int shapes[4] = '{SHAPE_SINGLE, SHAPE_NEST_SAME, SHAPE_NEST_DIFF, SHAPE_SINGLE};
    int trips[4] = '{3, 2, 9, 0};
    int bodies[4] = '{8, 1, 5, 64};
    vector_constants(prog);
    for (int number = 0; number < 4; number++) begin
      sweep_case_t item;
      item.shape    = shape_e'(shapes[number]);
      item.mode     = (number == 2) ? MODE_TAIL : MODE_PLAIN;
      item.count    = (item.mode == MODE_TAIL) ? 8 * trips[number] - 3 : trips[number];
      item.trips    = trips[number];
      item.body     = bodies[number];
      item.distance = 0;
      item.bundles  = shape_bundles(item.shape, item.trips, item.body);
      emit_case(prog, item, number);
    end
    for (int bundle = 0; bundle < 40; bundle++) begin
      prog.add(body_add(bundle));
      if (bundle % 2 == 0) prog.add(cas_enc::m_imm("LW", 19, R_POINTER, 2));
      prog.stop();
    end
    clear_loops(prog);
    finish(prog);
    return prog;
  endfunction

  // Cycles of each commit from the first, over one run
  task automatic stamped_run(cas_prog prog, output longint offsets[$], output bit reached);
    stamps.delete();
    env.run(prog, 200000, reached);
    offsets.delete();
    foreach (stamps[index]) offsets.push_back(stamps[index].cycle - stamps[0].cycle);
  endtask

  // --------------------------------------------------------------------------
  // A warm cache runs code in the cycles of the ITCM
  // --------------------------------------------------------------------------
  task automatic icache_timing();
    cas_prog itcm_prog = loop_program(cas_pkg::ITCM_BASE);
    cas_prog ext_prog = loop_program(CODE_EXT + (cas_pkg::ITCM_BASE & 32'h3F));
    longint itcm_cycles[$];
    longint cold_cycles[$];
    longint warm_cycles[$];
    bit reached;
    fork
      watch_commits();
    join_none
    env.load_random_data(gen);
    if (ext_prog.words.size() * 4 > 8192) env.error("program larger than the cache");

    env.load_program(itcm_prog);
    stamped_run(itcm_prog, itcm_cycles, reached);
    if (!reached) return;

    env.load_program(ext_prog);
    env.icache_enable(1);
    stamped_run(ext_prog, cold_cycles, reached);
    if (!reached) return;
    stamped_run(ext_prog, warm_cycles, reached);
    if (!reached) return;

    env.checks++;
    if (warm_cycles.size() != itcm_cycles.size()) begin
      env.error(
          $sformatf(
          "warm run committed %0d bundles, the ITCM run %0d", warm_cycles.size(), itcm_cycles.size()
          ));
      return;
    end
    foreach (itcm_cycles[index]) begin
      if (warm_cycles[index] != itcm_cycles[index]) begin
        env.error($sformatf(
                  "bundle %0d of the warm run at cycle %0d, in the ITCM at %0d",
                  index,
                  warm_cycles[index],
                  itcm_cycles[index]
                  ));
        break;
      end
    end
    $display("icache_timing: %0d bundles in %0d cycles from the ITCM, %0d warm, %0d cold",
             itcm_cycles.size(), itcm_cycles[$], warm_cycles[$], cold_cycles[$]);
  endtask

  // --------------------------------------------------------------------------
  // Demand miss delay with a fixed-latency slave and an idle master
  // --------------------------------------------------------------------------
  task automatic icache_miss();
    cas_prog prog = loop_program(CODE_EXT + 32'h1000);
    int beats = env.build_m ? 4 : 8;
    longint latency;
    bit reached;
    env.sysmem.stall_percent = 0;
    env.sysmem.latency_min   = REFILL_LATENCY;
    env.sysmem.latency_max   = REFILL_LATENCY;
    env.sysmem.ahb_wait_max  = 1;
    env.load_random_data(gen);
    env.load_program(prog);
    env.icache_enable(1);
    miss_start.delete();
    miss_worst = 0;
    miss_count = 0;
    miss_watch = 1;
    miss_trace = $test$plusargs("refills");
    fork
      watch_misses();
    join_none
    env.run(prog, 200000, reached);
    miss_watch = 0;
    if ($test$plusargs("refills"))
      foreach (env.sysmem.refills[index])
        $display(
            "icache_miss: refill of %08h taken in cycle %0d",
            env.sysmem.refills[index].addr,
            env.sysmem.refills[index].cycle
        );
    latency = env.sysmem.refill_latency_max;
    env.checks++;
    if (miss_count == 0) env.error("no demand miss measured");
    if (latency == 0) env.error("no refill latency measured on the bus");
    if (miss_worst > latency + beats + 4)
      env.error($sformatf(
                "a demand miss took %0d cycles over a hit, over L + B + 4 = %0d",
                miss_worst,
                latency + beats + 4
                ));
    $display("icache_miss: %0d demand misses, worst %0d cycles over a hit, L %0d, B %0d",
             miss_count, miss_worst, latency, beats);
  endtask

  // --------------------------------------------------------------------------
  // A demand miss behind the prefetch of another line in its half
  // --------------------------------------------------------------------------
  // Lines n and n + 1 of the external code run straight on into line n + 2,
  // whose single-line demand refill prefetches line n + 3 into the odd half.
  // The first bundle of line n + 2 jumps to line n + 7, also odd, whose
  // window partner n + 8 was cached by a first call. The demand for n + 7
  // finds the odd slot busy with the prefetch, waits for it and then makes
  // its own refill. Its cost over a hit is judged against 2 (L + B) + 4,
  // with a fixed-latency slave and no other traffic on the master.
  task automatic icache_miss_prefetch();
    cas_prog prog = frame();
    logic [31:0] base = CODE_EXT + 32'h4000;
    cas_prog ext = new(base);
    logic [26:0] line_n = base[31:5];
    int beats = env.build_m ? 4 : 8;
    longint latency;
    longint bound;
    int prefetch_index = -1;
    int target_index = -1;
    bit reached;

    prog.li(R_JUMP, base + 32'h100);
    prog.one(cas_enc::r("JR", 0, R_JUMP, 0));
    prog.label("primed");
    prog.li(R_JUMP, base);
    prog.one(cas_enc::r("JR", 0, R_JUMP, 0));
    prog.label("back");
    finish(prog);

    for (int bundle = 0; ext.here() < base + 32'h40; bundle++) ext.one(body_add(bundle));
    ext.add_ref(cas_enc::j("J", 0), "target", FIX_J);
    ext.stop();
    while (ext.here() < base + 32'hE0) ext.one(cas_enc::nop());
    ext.label("target");
    for (int bundle = 0; bundle < 3; bundle++) ext.one(body_add(bundle));
    ext.li(R_JUMP, prog.addr_of("back"));
    ext.one(cas_enc::r("JR", 0, R_JUMP, 0));
    while (ext.here() < base + 32'h100) ext.one(cas_enc::nop());
    ext.li(R_JUMP, prog.addr_of("primed"));
    ext.one(cas_enc::r("JR", 0, R_JUMP, 0));
    ext.finish();

    env.sysmem.stall_percent = 0;
    env.sysmem.latency_min   = REFILL_LATENCY;
    env.sysmem.latency_max   = REFILL_LATENCY;
    env.sysmem.ahb_wait_max  = 1;
    env.load_random_data(gen);
    env.load_program(ext);
    env.icache_enable(1);
    miss_start.delete();
    miss_delay.delete();
    miss_worst = 0;
    miss_count = 0;
    miss_watch = 1;
    miss_trace = $test$plusargs("refills");
    fork
      watch_misses();
    join_none
    env.run_and_compare(prog);
    miss_watch = 0;

    foreach (env.sysmem.refills[index]) begin
      if ($test$plusargs("refills"))
        $display("icache_miss_prefetch: refill of %08h taken in cycle %0d",
                 env.sysmem.refills[index].addr, env.sysmem.refills[index].cycle);
      if (env.sysmem.refills[index].addr[31:5] == line_n + 27'd3) prefetch_index = index;
      if (env.sysmem.refills[index].addr[31:5] == line_n + 27'd7) target_index = index;
    end
    latency = env.sysmem.refill_latency_max;
    bound   = 2 * (latency + beats) + 4;
    env.checks++;
    if (latency == 0) env.error("no refill latency measured on the bus");
    if (prefetch_index < 0 || target_index < 0 || target_index < prefetch_index) begin
      env.error($sformatf("line n + 3 was not prefetched ahead of the demand for n + 7 (%0d, %0d)",
                          prefetch_index, target_index));
      return;
    end
    if (!miss_delay.exists(line_n + 27'd7)) begin
      env.error("the demand for line n + 7 was not measured as a miss of one line");
      return;
    end
    if (miss_delay[line_n+27'd7] > bound)
      env.error($sformatf("the demand behind the prefetch took %0d cycles over a hit, over %0d",
                          miss_delay[line_n+27'd7], bound));
    $display("icache_miss_prefetch: demand behind a prefetch %0d cycles over a hit, L %0d, B %0d, %s",
             miss_delay[line_n+27'd7], latency, beats,
             $sformatf("bound 2 (L + B) + 4 = %0d", bound));
  endtask

  // --------------------------------------------------------------------------
  // An MPU write while a demand waits for a busy slot
  // --------------------------------------------------------------------------
  // The layout of icache_miss_prefetch under an executable region of lines n
  // to n + 13: the branch to line n + 7 waits for the odd slot, which holds
  // the prefetch of line n + 3, and the memory model holds that refill's data.
  // The host then shrinks the region to lines n to n + 5. The demand must be
  // looked up again once the slot is free and raise FETCH_FAULT, and no refill
  // of a line outside the region may start after the write (the memory model
  // fails any refill of those lines). The handler returns to the ITCM, where
  // the cause and TVAL are read into registers for the final compare.
  task automatic icache_mpu_wait();
    cas_prog prog = frame();
    logic [31:0] base = CODE_EXT + 32'hC000;
    cas_prog ext = new(base);
    logic [26:0] line_n = base[31:5];
    logic [31:0] new_limit = base + 32'h80;
    logic [1:0] resp;
    int faults_seen;
    bit prefetch_taken;
    bit write_done = 0;
    bit left_halt = 0;
    bit reached;

    ext_regions(prog, base, base + 32'h180, 3'b100);
    mpu_enable(prog);
    // Line n + 8 is made warm first, so that the redirect window of the
    // branch needs no refill in the even half
    prog.li(R_JUMP, base + 32'h100);
    prog.one(cas_enc::r("JR", 0, R_JUMP, 0));
    prog.label("primed");
    li_label(prog, R_RETURN, "back");
    prog.li(R_JUMP, base);
    prog.one(cas_enc::r("JR", 0, R_JUMP, 0));
    prog.label("back");
    read_trap(prog, 2, 3);
    prog.one(cas_enc::u("MOVI", R_RETURN, 0));
    finish(prog);
    resolve_addresses(prog);

    for (int bundle = 0; ext.here() < base + 32'h40; bundle++) ext.one(body_add(bundle));
    ext.add_ref(cas_enc::j("J", 0), "target", FIX_J);
    ext.stop();
    while (ext.here() < base + 32'hE0) ext.one(cas_enc::nop());
    ext.label("target");
    for (int bundle = 0; bundle < 3; bundle++) ext.one(body_add(bundle));
    ext.li(R_JUMP, prog.addr_of("back"));
    ext.one(cas_enc::r("JR", 0, R_JUMP, 0));
    while (ext.here() < base + 32'h100) ext.one(cas_enc::nop());
    ext.li(R_JUMP, prog.addr_of("primed"));
    ext.one(cas_enc::r("JR", 0, R_JUMP, 0));
    ext.finish();

    env.sysmem.stall_percent = 0;
    env.sysmem.latency_min   = REFILL_LATENCY;
    env.sysmem.latency_max   = REFILL_LATENCY;
    env.sysmem.ahb_wait_max  = 1;
    edge_data();
    env.load_program(prog);
    env.load_program(ext);
    env.icache_enable(1);
    env.sysmem.refill_hold_lines[line_n+27'd3] = 1;
    env.begin_run(prog);
    wait_refill(line_n + 27'd3, left_halt, prefetch_taken);
    env.checks++;
    if (!prefetch_taken) env.error("line n + 3 was never prefetched");
    // Time for line n + 2 to arrive and its branch to commit
    repeat (300) @(negedge env.ctl.clk);
    foreach (env.sysmem.refills[index]) begin
      env.checks++;
      if (env.sysmem.refills[index].addr[31:5] == line_n + 27'd7)
        env.error("line n + 7 was read while its slot held the prefetch");
    end

    // The write waits for the held refill's last beat in both builds, and the
    // register bus drains meanwhile, so no refill starts. The write takes
    // effect before the demand is looked up again, while the core commits
    // nothing.
    fork
      begin
        env.host.write32(env.MPU + 32'h100 + 32'(16 * 2) + 32'h4, {new_limit[31:6], 6'd0}, resp);
        write_done = 1;
      end
    join_none
    for (int wait_cycles = 0; wait_cycles < 400 && !write_done; wait_cycles++)
      @(negedge env.ctl.clk);
    env.checks++;
    if (write_done) env.error("the MPU write did not wait for the refill held by the slave");
    env.model.rgn_limit[2] = {new_limit[31:6], 6'd0};
    env.sysmem.refill_forbid_base  = new_limit + 32'h40;
    env.sysmem.refill_forbid_limit = base + 32'h1000;
    env.sysmem.refill_hold_lines.delete();
    wait (write_done);
    env.expect_equal("host MPU write response", resp, 2'b00);
    for (int wait_cycles = 0; wait_cycles < 50000 && !env.ctl.halted; wait_cycles++)
      @(negedge env.ctl.clk);
    env.end_run(prog, 50000, left_halt, reached);
    if (reached) env.compare_state();
    env.sysmem.refill_forbid_base  = '0;
    env.sysmem.refill_forbid_limit = '0;
    faults_seen = env.sb.cause_count.exists(int'(cas_pkg::CAUSE_FETCH_FAULT)) ?
        env.sb.cause_count[int'(cas_pkg::CAUSE_FETCH_FAULT)] : 0;
    env.expect_equal("FETCH_FAULT entries", faults_seen, 1);
    $display("icache_mpu_wait: %0d refills, %0d FETCH_FAULT, none of a line outside the region",
             env.sysmem.refills.size(), faults_seen);
  endtask

  // --------------------------------------------------------------------------
  // A host MPU write and a refill that the slave has taken
  // --------------------------------------------------------------------------
  // The core jumps to a line of external code whose refill the slave takes
  // and holds. A random 5 to 60 cycles later the host writes an MPU register.
  // The refill was checked under the old settings, so the write is answered
  // only after the refill's last beat has arrived. The write moves the base of
  // region 14, which no access of the test uses, so the run stays the same.
  task automatic icache_mpu_refill();
    cas_prog prog = frame();
    logic [31:0] base = CODE_EXT + 32'hD400;
    cas_prog ext = new(base);
    logic [26:0] line = base[31:5];
    logic [1:0] resp;
    int delay = gen.range(5, 60);
    int held_cycles = 300;
    bit taken;
    bit write_done = 0;
    bit left_halt = 0;
    bit reached;
    longint taken_cycle;
    longint released;
    longint answered;
    int outstanding_at_answer;

    ext_regions(prog, base, base + 32'h3C0, 3'b111);
    mpu_enable(prog);
    li_label(prog, R_RETURN, "back");
    prog.li(R_JUMP, base);
    prog.one(cas_enc::r("JR", 0, R_JUMP, 0));
    prog.label("back");
    prog.one(cas_enc::u("MOVI", R_RETURN, 0));
    finish(prog);
    resolve_addresses(prog);

    ext.one(cas_enc::u("MOVI", 1, 11));
    ext.one(cas_enc::u("MOVI", 2, 22));
    ext.li(R_JUMP, prog.addr_of("back"));
    ext.one(cas_enc::r("JR", 0, R_JUMP, 0));
    ext.finish();

    env.sysmem.stall_percent = 0;
    env.sysmem.latency_min   = REFILL_LATENCY;
    env.sysmem.latency_max   = REFILL_LATENCY;
    edge_data();
    env.load_program(prog);
    env.load_program(ext);
    env.icache_enable(1);
    env.sysmem.refill_hold_lines[line] = 1;
    env.begin_run(prog);
    wait_refill(line, left_halt, taken);
    taken_cycle = env.ctl.cycle;
    env.checks++;
    if (!taken) begin
      env.error("the refill of the external line was never taken");
      return;
    end

    repeat (delay) @(negedge env.ctl.clk);
    fork
      begin
        env.host.write32(env.MPU + 32'h100 + 32'(16 * 14), 32'h0123_4540, resp);
        answered = env.ctl.cycle;
        outstanding_at_answer = env.sysmem.refill_outstanding;
        write_done = 1;
      end
    join_none
    repeat (held_cycles) @(negedge env.ctl.clk);
    env.checks++;
    if (write_done) begin
      env.error($sformatf(
                "the MPU write was answered %0d cycles after the refill was taken, while the slave held it",
                answered - taken_cycle));
    end
    released = env.ctl.cycle;
    env.sysmem.refill_hold_lines.delete();
    for (int wait_cycles = 0; wait_cycles < 2000 && !write_done; wait_cycles++)
      @(negedge env.ctl.clk);
    env.checks++;
    if (!write_done) begin
      env.error("the MPU write was not answered after the refill was released");
      return;
    end
    env.expect_equal("host MPU write response", resp, 2'b00);
    env.expect_equal("refills outstanding when the MPU write was answered", outstanding_at_answer, 0);
    env.model.rgn_base[14] = 32'h0123_4540 & 32'hFFFF_FFC1;
    $display("icache_mpu_refill: write sent %0d cycles after the refill was taken, answered %0d cycles after the slave let it go",
             delay, answered - released);
    for (int wait_cycles = 0; wait_cycles < 50000 && !env.ctl.halted; wait_cycles++)
      @(negedge env.ctl.clk);
    env.end_run(prog, 50000, left_halt, reached);
    if (reached) env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // Changed code runs from the cache until it is invalidated
  // --------------------------------------------------------------------------
  task automatic icache_stale();
    cas_prog first = new(CODE_EXT + 32'h2000);
    cas_prog second = new(CODE_EXT + 32'h2000);
    logic [31:0] value;
    bit reached;
    first.one(cas_enc::u("MOVI", 10, 111));
    finish(first);
    second.one(cas_enc::u("MOVI", 10, 222));
    finish(second);
    env.load_random_data(gen);
    env.icache_enable(1);
    env.load_program(first);
    env.run(first, 20000, reached);
    if (!reached) return;
    // The memory changes and the model keeps the cached words
    foreach (second.words[index]) begin
      logic [31:0] addr = second.base + 32'(4 * index);
      env.sysmem.write64(addr & ~32'h7, {second.words[index], second.words[index]},
                         addr[2] ? 8'hF0 : 8'h0F);
    end
    env.run(first, 20000, reached);
    if (!reached) return;
    env.reg_read(0, 10, 0, value);
    env.expect_equal("r10 from the stale line", value, 32'd111);
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_ICACHE_INV_ADDR), second.base + 32'h4);
    env.model.load_program(second);
    env.run(second, 20000, reached);
    if (!reached) return;
    env.reg_read(0, 10, 0, value);
    env.expect_equal("r10 after the invalidation", value, 32'd222);
  endtask

  // --------------------------------------------------------------------------
  // FETCH_FAULT with the cache off, and FETCH_ERROR from a failing line
  // --------------------------------------------------------------------------
  task automatic icache_errors();
    cas_prog prog = new(CODE_EXT + 32'h3000);
    bit reached;
    prog.one(cas_enc::u("MOVI", 10, 5));
    finish(prog);
    env.load_random_data(gen);
    env.load_program(prog);
    // Disabled: the first bundle faults, and the core stops with IE at 0
    env.icache_enable(0);
    env.run(prog, 20000, reached);
    env.block_reset(8);
    env.load_random_data(gen);
    env.load_program(prog);
    env.icache_enable(1);
    env.sysmem.error_lines[prog.base[31:5]] = 1;
    env.model.error_lines[prog.base[31:5]]  = 1;
    env.run(prog, 20000, reached);
    env.sysmem.error_lines.delete();
    env.model.error_lines.delete();

    // A failing line that is read with the window but never executed
    env.block_reset(8);
    env.load_random_data(gen);
    env.load_program(prog);
    env.icache_enable(1);
    env.sysmem.error_lines[prog.base[31:5]+27'd1] = 1;
    env.model.error_lines[prog.base[31:5]+27'd1]  = 1;
    env.run(prog, 20000, reached);
    env.checks++;
    if (!reached) env.error("a line only read ahead stopped the program");
    env.sysmem.error_lines.delete();
    env.model.error_lines.delete();
  endtask

  // --------------------------------------------------------------------------
  // The cause of a bundle that runs over a failed or a denied line
  // --------------------------------------------------------------------------
  // Two executable regions, [E, E + 0x200) and [E + 0x240, E + 0x400), leave
  // two denied lines between them and denied code after them. Each case jumps
  // from the ITCM to a bundle that has no stop bit before the next line, and
  // the handler comes back to the ITCM, where the cause and TVAL are read into
  // registers that the final compare judges against the model.
  task automatic icache_fault_order();
    cas_prog prog = frame();
    logic [31:0] ext = CODE_EXT + 32'hA000;
    logic [31:0] starts[5] = '{ext + 32'h0FC, ext + 32'h15C, ext + 32'h1FC, ext + 32'h23C,
                               ext + 32'h3F0};
    logic [31:0] failed[4] = '{ext + 32'h100, ext + 32'h140, ext + 32'h240, ext + 32'h3E0};
    logic [31:0] good_ends[2] = '{ext + 32'h0FC, ext + 32'h1FC};
    int errors_seen;
    int faults_seen;
    ext_regions(prog, ext, ext + 32'h1C0, 3'b100);
    mpu_region(prog, 4, ext + 32'h240, ext + 32'h3C0, 3'b100, 24'd0);
    mpu_enable(prog);
    foreach (starts[number]) begin
      li_label(prog, R_RETURN, $sformatf("back_%0d", number));
      prog.li(R_JUMP, starts[number]);
      prog.one(cas_enc::r("JR", 0, R_JUMP, 0));
      prog.label($sformatf("back_%0d", number));
      read_trap(prog, 2 + 2 * number, 3 + 2 * number);
    end
    prog.one(cas_enc::u("MOVI", R_RETURN, 0));
    finish(prog);
    resolve_addresses(prog);

    // The last syllable of each good line before a bad one has no stop bit
    foreach (good_ends[number]) begin
      cas_prog piece = new(good_ends[number]);
      piece.add(body_add(number));
      env.load_program(piece);
    end
    foreach (failed[number]) begin
      env.sysmem.error_lines[failed[number][31:5]] = 1;
      env.model.error_lines[failed[number][31:5]]  = 1;
    end
    edge_data();
    env.icache_enable(1);
    env.sysmem.refill_forbid_base  = ext + 32'h200;
    env.sysmem.refill_forbid_limit = ext + 32'h240;
    env.run_and_compare(prog);
    env.sysmem.refill_forbid_base  = '0;
    env.sysmem.refill_forbid_limit = '0;
    env.sysmem.error_lines.delete();
    env.model.error_lines.delete();

    // The cases are what they are meant to be: three bundles that reach a
    // failed line first, two that reach a denied line first
    errors_seen = env.sb.cause_count.exists(int'(cas_pkg::CAUSE_FETCH_ERROR)) ?
        env.sb.cause_count[int'(cas_pkg::CAUSE_FETCH_ERROR)] : 0;
    faults_seen = env.sb.cause_count.exists(int'(cas_pkg::CAUSE_FETCH_FAULT)) ?
        env.sb.cause_count[int'(cas_pkg::CAUSE_FETCH_FAULT)] : 0;
    env.checks++;
    if (errors_seen != 3 || faults_seen != 2)
      env.error($sformatf("%0d FETCH_ERROR and %0d FETCH_FAULT entries, not 3 and 2", errors_seen,
                          faults_seen));
    $display("icache_fault_order: %0d FETCH_ERROR and %0d FETCH_FAULT entries", errors_seen,
             faults_seen);
  endtask

  // --------------------------------------------------------------------------
  // Code up to the end of an executable region
  // --------------------------------------------------------------------------
  // The last line of the region is odd, so its demand refill would prefetch
  // the next line, which no region lets execute. The memory model fails any
  // refill of that line. Only the last bundles of the code run.
  task automatic icache_region_end();
    cas_prog prog = frame();
    cas_prog ext = new(CODE_EXT + 32'h8000);
    logic [31:0] region_end = ext.base + 32'h400;
    ext_regions(prog, ext.base, region_end - 32'h40, 3'b100);
    mpu_enable(prog);
    // The jump lands in the last line of the region, so the redirect window is
    // denied, the line is read alone, and its demand refill looks the next
    // line up for a prefetch
    prog.li(R_JUMP, region_end - 32'h1C);
    prog.one(cas_enc::r("JR", 0, R_JUMP, 0));
    prog.label("back");
    finish(prog);
    for (int bundle = 0; ext.here() < region_end - 32'hC; bundle++) ext.one(body_add(bundle));
    ext.li(R_JUMP, prog.addr_of("back"));
    ext.one(cas_enc::r("JR", 0, R_JUMP, 0));
    ext.finish();
    env.checks++;
    if (ext.here() != region_end) env.error("external code does not end at the region end");
    edge_data();
    env.load_program(ext);
    env.icache_enable(1);
    env.sysmem.refill_forbid_base  = region_end;
    env.sysmem.refill_forbid_limit = region_end + 32'h400;
    env.run_and_compare(prog);
    env.sysmem.refill_forbid_base  = '0;
    env.sysmem.refill_forbid_limit = '0;
    $display("icache_region_end: %0d refills, none past the region", env.sysmem.refills.size());
  endtask


  // --------------------------------------------------------------------------
  // Interrupt and debug halt while the fetcher waits on a held refill
  // --------------------------------------------------------------------------
  localparam int R_JUMP = 12;

  // ITCM frame that jumps to external code, which jumps back to a spin
  function void jump_out(cas_prog prog, cas_prog ext, int bundles);
    prog.li(R_JUMP, ext.base);
    prog.one(cas_enc::r("JR", 0, R_JUMP, 0));
    spin(prog, "spin");
    for (int bundle = 0; bundle < bundles; bundle++) ext.one(body_add(bundle));
    ext.li(R_JUMP, prog.addr_of("spin"));
    ext.one(cas_enc::r("JR", 0, R_JUMP, 0));
    ext.finish();
  endfunction

  task automatic icache_wait();
    cas_prog prog;
    cas_prog ext = new(CODE_EXT + 32'h4000);
    bit seen;
    longint raised;
    enable     = '0;
    enable[0]  = 1;
    prio[0]    = 1;
    actions[0] = ACT_MASK;
    prog       = irq_frame();
    jump_out(prog, ext, 20);
    edge_data();
    env.load_program(ext);
    env.icache_enable(1);
    env.sysmem.refill_hold = 1;
    start(prog);
    wait_pc("icache_wait", ext.base, STEP_CYCLES, seen);
    if (!seen) return;

    // The slave holds the line for thousands of cycles, and an interrupt
    // is taken at the boundary before the awaited bundle
    cycles(4000);
    @(negedge env.ctl.clk);
    raised = env.ctl.cycle;
    env.set_line(0, 1);
    wait_entry("icache_wait", 0, 1, 500, seen);
    cycles(20);
    env.set_line(0, 0);
    if (seen) begin
      cas_scoreboard::irq_event_t entry = env.sb.irq_log[$];
      int latency = int'(entry.handler_cycle - raised);
      env.expect_equal("interrupt entry address", entry.pc, ext.base);
      env.expect_equal("interrupt latency during a refill wait", latency, LATENCY_TARGET);
      $display("icache_wait: interrupt latency %0d cycles during the wait", latency);
    end

    // After the return the fetcher waits again, and a debug halt stops it
    cycles(3000);
    halt_and_compare("icache_wait");
    env.sysmem.refill_hold = 0;
  endtask

  // --------------------------------------------------------------------------
  // ENABLE cleared by a handler under a buffered external loop
  // --------------------------------------------------------------------------
  // The handler of line 0 clears ICACHE_CTRL.ENABLE and returns into the
  // loop, whose next bundle must then raise FETCH_FAULT.
  task automatic icache_disable_handler();
    cas_prog prog = new();
    cas_prog ext = new(CODE_EXT + 32'h5000);
    logic [31:0] words[4];
    bit seen;
    enable    = '0;
    enable[0] = 1;
    prio[0]   = 1;
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();

    // An interrupt turns the cache off and returns, a fault ends in the spin
    prog.label("handler");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_CAUSE));
    prog.one(cas_enc::m_imm("LW", 20, R_ADDR, 0));
    prog.one(cas_enc::i("SRLI", 22, 20, 31));
    prog.one(cas_enc::u("MOVI", 23, 0));
    prog.add_ref(cas_enc::b("BEQ", 22, 23, 0), "fault", FIX_B);
    prog.stop();
    prog.li(R_ADDR, IRQ + 32'(cas_pkg::IRQ_ENABLE));
    prog.one(cas_enc::u("MOVI", R_SCRATCH, 0));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.li(R_ADDR, env.SYS + 32'(cas_pkg::SYS_ICACHE_CTRL));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::rett());
    prog.label("fault");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_EPC));
    prog.one(cas_enc::m_imm("LW", 21, R_ADDR, 0));
    prog.add_ref(cas_enc::j("J", 0), "spin", FIX_J);
    prog.stop();

    prog.label("start");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(R_SCRATCH, prog.addr_of("handler"));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prio_words(words);
    cas_gen::irq_config(prog, enable, words);
    set_ie(prog, 1);
    prog.li(R_JUMP, ext.base);
    prog.one(cas_enc::r("JR", 0, R_JUMP, 0));
    spin(prog, "spin");

    // External loop of 4 bundles and many trips, held in the loop buffer
    ext.add_ref(cas_enc::loopi(0, 0, 4000, 0), "loop_end", FIX_END);
    ext.stop();
    for (int bundle = 0; bundle < 4; bundle++) ext.one(body_add(bundle));
    ext.label("loop_end");
    ext.li(R_JUMP, prog.addr_of("spin"));
    ext.one(cas_enc::r("JR", 0, R_JUMP, 0));
    ext.finish();

    edge_data();
    env.load_program(ext);
    env.icache_enable(1);
    start(prog);
    wait_pc("icache_disable_handler", ext.base, STEP_CYCLES, seen);
    if (!seen) return;
    cycles(600);
    env.set_line(0, 1);
    wait_pc("icache_disable_handler", prog.addr_of("spin"), 2000, seen);
    env.set_line(0, 0);
    cycles(100);
    halt_and_compare("icache_disable_handler");
  endtask

  // --------------------------------------------------------------------------
  // Core reset with both refill slots reading, and an immediate restart
  // --------------------------------------------------------------------------
  task automatic icache_core_reset();
    cas_prog first = loop_program(CODE_EXT + 32'h6000);
    cas_prog second = new(CODE_EXT + 32'h6000);
    bit reached;
    env.load_random_data(gen);
    env.load_program(first);
    env.icache_enable(1);
    env.sysmem.latency_min = 200;
    env.sysmem.latency_max = 400;
    env.begin_run(first);
    // Both slots have a read out once two refills are outstanding in build M.
    // The AHB bridge runs one burst at a time, so build N waits for one.
    begin
      int wanted = env.build_m ? 2 : 1;
      for (
          int wait_cycles = 0;
          wait_cycles < 5000 && env.sysmem.refill_outstanding < wanted;
          wait_cycles++
      )
      @(negedge env.ctl.clk);
      env.checks++;
      if (env.sysmem.refill_outstanding < wanted)
        env.error($sformatf("never %0d refills outstanding", wanted));
    end
    env.sb.armed = 0;
    env.core_reset();
    // New code behind the old reads, so an old answer taken as new shows
    for (int bundle = 0; bundle < 30; bundle++) second.one(body_add(bundle, 3));
    finish(second);
    env.load_program(second);
    env.sysmem.latency_min = 2;
    env.sysmem.latency_max = 12;
    env.run(second, 20000, reached);
    env.checks++;
    if (env.sysmem.max_refills > 2)
      env.error($sformatf("%0d refills outstanding", env.sysmem.max_refills));
    if (reached) env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // Block reset in the middle of a refill, and an access right after it
  // --------------------------------------------------------------------------
  task automatic icache_block_reset();
    cas_prog prog = loop_program(CODE_EXT + 32'h7000);
    bit reached;
    env.load_random_data(gen);
    env.load_program(prog);
    env.icache_enable(1);
    env.sysmem.latency_min = 100;
    env.sysmem.latency_max = 200;
    env.begin_run(prog);
    for (
        int wait_cycles = 0; wait_cycles < 5000 && env.sysmem.refill_outstanding == 0; wait_cycles++
    )
      @(negedge env.ctl.clk);
    env.sb.armed = 0;
    env.block_reset(4);
    // The cache comes out of the block reset disabled, empty and readable
    begin
      logic [31:0] value;
      env.host.peek(env.SYS + 32'(cas_pkg::SYS_ICACHE_CTRL), value);
      env.expect_equal("ICACHE_CTRL after a block reset", value, 32'd0);
      env.host.peek(env.SYS + 32'(cas_pkg::SYS_ICACHE_MISSES), value);
      env.expect_equal("ICACHE_MISSES after a block reset", value, 32'd0);
    end
    env.sysmem.latency_min = 2;
    env.sysmem.latency_max = 12;
    env.load_random_data(gen);
    env.load_program(prog);
    env.icache_enable(1);
    env.run(prog, 200000, reached);
    if (reached) env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // The full DTCM and DMA load with the core's program in system memory
  // --------------------------------------------------------------------------
  // Refills share the system master with the four DMA channels, and the wait
  // bound, the shares and the outstanding reads are judged as in dma_load.
  task automatic icache_dma_load();
    frame_base = CODE_EXT + (cas_pkg::ITCM_BASE & 32'h3F);
    env.icache_enable(1);
    dma_load();
    $display("icache_dma_load: %0d refills, at most %0d outstanding", env.sysmem.refills.size(),
             env.sysmem.max_refills);
    env.checks++;
    if (env.sysmem.refills.size() == 0) env.error("no refill made under the load");
    frame_base = cas_pkg::ITCM_BASE;
  endtask

  // --------------------------------------------------------------------------
  // Random programs from system memory under host invalidations
  // --------------------------------------------------------------------------
  // The generator's default mix runs from system memory, and the host
  // invalidates all lines or one line of the program at random times, which
  // the model does not see because it changes nothing.
  // With DMA set, all four channels stream between system memory and a DTCM
  // area above the program's data, so refills meet DMA reads on the master.
  task automatic icache_random(int bundles, bit dma = 0);
    cas_prog prog;
    cas_fill fill;
    bit reached;
    bit done = 0;
    int invalidations = 0;
    int weights[CHANNELS] = '{1, 2, 3, 4};
    desc_t descs[CHANNELS];
    gen.code_base = CODE_EXT + 32'h1_0000 + (cas_pkg::ITCM_BASE & 32'h3F);
    prog = gen.program_random(bundles);
    gen.code_base = cas_pkg::ITCM_BASE;
    fill = new(env, seed);
    env.load_random_data(gen);
    fill.dtcm(32'(4 * cas_gen::DATA_WORDS));
    env.load_program(prog);
    fill.report("icache_random");
    env.icache_enable(1);
    if (dma) begin
      // A slow slave lets the DMA fill its eight reads beside the refills
      env.sysmem.latency_min = 30;
      env.sysmem.latency_max = 60;
      dma_saturate(weights, descs);
      foreach (descs[channel]) start_channel(channel);
    end
    fork
      begin
        env.run(prog, 50 * bundles + 100000, reached);
        done = 1;
      end
      while (!done) begin
        repeat (gen.range(40, 400)) @(negedge env.ctl.clk);
        if (done) break;
        if (gen.chance(30)) begin
          env.host.poke(env.SYS + 32'(cas_pkg::SYS_ICACHE_INV), 32'd1);
        end else begin
          env.host.poke(env.SYS + 32'(cas_pkg::SYS_ICACHE_INV_ADDR), prog.base + 32'(4 * gen.range(
                        0, prog.words.size() - 1)));
        end
        invalidations++;
      end
    join
    if (dma) begin
      dma_release("icache_random", descs);
      $display("icache_random: up to %0d DMA reads and %0d refills outstanding",
               env.sysmem.max_dma_reads, env.sysmem.max_refills);
      env.checks++;
      if (env.build_m && env.sysmem.max_dma_reads != 8)
        env.error($sformatf(
                  "the DMA held %0d reads out beside the refills, not 8", env.sysmem.max_dma_reads
                  ));
      if (reached) env.compare_state(32'h0, 32'(4 * cas_gen::DATA_WORDS));
    end else if (reached) begin
      env.compare_state(32'h0, env.model.dtcm_size);
    end
    $display("icache_random: %0d bundles committed, %0d traps, %0d host invalidations, %0d refills",
             env.sb.commits, env.sb.traps, invalidations, env.sysmem.refills.size());
  endtask

  // --------------------------------------------------------------------------
  // Random programs that call between the ITCM and external code
  // --------------------------------------------------------------------------
  // The generator writes one program in two parts, one in the ITCM and one in
  // system memory, and switches between them at random with a jump through
  // r29 to where the other part goes on. Its units (bundles, loops, branches,
  // faults, QPP blocks) never span a switch. Both parts also hold:
  // - jumps to code that does not run, whose trap the plain handler turns
  //   into a return by adding r27 to EPC: a denied line in the gap between
  //   the two executable regions of the external code, a bundle whose second
  //   syllable lies past the first region's end (FETCH_FAULT), and a line
  //   whose refill fails (FETCH_ERROR);
  // - calls through r30 to a routine in the second region, whose next line
  //   fails and is only prefetched;
  // - invalidations of all lines or of one line from the core;
  // - in the ITCM part, ENABLE cleared around a jump to external code, which
  //   raises FETCH_FAULT, and set again; in the external part, ENABLE cleared
  //   by the code itself, whose next bundle faults and returns into the ITCM
  //   part, which sets it again.
  // While it runs, the host invalidates lines, or halts the core, steps it one
  // to three bundles and resumes it, at random times. The memory model fails
  // any refill of a line that no region lets execute.
  localparam logic [31:0] CALLS_EXT = CODE_EXT + 32'h2_0000;
  localparam logic [31:0] CALLS_GAP = CALLS_EXT + 32'h8000;
  localparam logic [31:0] CALLS_SECOND = CALLS_EXT + 32'h8400;
  localparam logic [31:0] CALLS_ROUTINE = CALLS_SECOND + 32'h40;
  localparam int R_LINK = 30;

  int calls_made[string];

  function void calls_count(string kind);
    calls_made[kind] = calls_made.exists(kind) ? calls_made[kind] + 1 : 1;
  endfunction

  function void calls_jump(cas_prog prog, logic [31:0] target);
    prog.li(R_SCRATCH, target);
    prog.one(cas_enc::r("JR", 0, R_SCRATCH, 0));
  endfunction

  // A jump to code whose fetch traps, so that the handler returns behind it
  function void calls_fault(cas_prog prog, logic [31:0] target, string kind);
    int hole = li_hole(prog, R_SKIP);
    calls_jump(prog, target);
    li_patch(prog, hole, R_SKIP, prog.here() - target);
    calls_count(kind);
  endfunction

  function void calls_enable(cas_prog prog, bit value);
    prog.li(R_ADDR, env.SYS + 32'(cas_pkg::SYS_ICACHE_CTRL));
    prog.one(cas_enc::u("MOVI", R_SCRATCH, int'(value)));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
  endfunction

  // A call, jump or invalidation of this test rather than a generator unit
  function void calls_special(cas_prog itcm, cas_prog ext, ref bit in_ext);
    cas_prog here_prog = in_ext ? ext : itcm;
    int kind = gen.range(0, 99);
    gen.flush_labels();
    if (kind < 30) begin
      // Switch to the other part
      calls_jump(here_prog, in_ext ? itcm.here() : ext.here());
      in_ext = !in_ext;
      gen.prog = in_ext ? ext : itcm;
      calls_count("switch");
    end else if (kind < 40) begin
      calls_fault(here_prog, CALLS_GAP + 32'(4 * gen.range(0, 255)), "denied line");
    end else if (kind < 46) begin
      calls_fault(here_prog, CALLS_GAP - 32'd4, "bundle past the region end");
    end else if (kind < 56) begin
      calls_fault(here_prog, CALLS_SECOND + 32'(4 * gen.range(0, 15)), "failed line");
    end else if (kind < 68) begin
      int hole = li_hole(here_prog, R_LINK);
      calls_jump(here_prog, CALLS_ROUTINE);
      li_patch(here_prog, hole, R_LINK, here_prog.here());
      calls_count("routine");
    end else if (kind < 80) begin
      here_prog.li(R_ADDR, env.SYS + 32'(gen.chance(30) ? cas_pkg::SYS_ICACHE_INV :
                                                          cas_pkg::SYS_ICACHE_INV_ADDR));
      here_prog.li(R_SCRATCH, CALLS_EXT + 32'(4 * gen.range(0, 2047)));
      here_prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
      calls_count("invalidation");
    end else if (!in_ext) begin
      calls_enable(itcm, 0);
      calls_fault(itcm, ext.base + 32'(4 * gen.range(0, 63)), "external jump with ENABLE at 0");
      calls_enable(itcm, 1);
    end else begin
      // The bundle behind the write faults, and the handler returns into the
      // ITCM part, which sets ENABLE again
      int hole = li_hole(ext, R_SKIP);
      calls_enable(ext, 0);
      li_patch(ext, hole, R_SKIP, itcm.here() - ext.here());
      in_ext   = 0;
      gen.prog = itcm;
      calls_enable(itcm, 1);
      calls_count("ENABLE cleared by external code");
    end
  endfunction

  // Halts the core, steps it and resumes it. Returns 1 if it stopped at the end.
  task automatic calls_steps(logic [31:0] end_pc, output bit ended, output int steps);
    longint start_cycle;
    ended = 0;
    steps = 0;
    // No interrupt is taken while halted or stepping, so the scoreboard's
    // check that an offered interrupt replaces the next bundle is off
    env.sb.irq_check_off = 1;
    if (env.sb.verbose) $display("%0d halt request", env.ctl.cycle);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd1);
    start_cycle = env.ctl.cycle;
    while (!env.ctl.halted && env.ctl.cycle - start_cycle < 20000) @(negedge env.ctl.clk);
    if (env.sb.verbose) $display("%0d halted, model pc %08h", env.ctl.cycle, env.model.pc);
    repeat (8) @(negedge env.ctl.clk);
    env.checks++;
    if (!env.ctl.halted) begin
      env.error("the core did not halt on DBG_CTRL.HALT");
      return;
    end
    if (env.model.pc == end_pc || env.ctl.fault) begin
      ended = 1;
      return;
    end
    for (int step = gen.range(1, 3); step > 0; step--) begin
      int done_before = env.sb.commits;
      if (env.sb.verbose) $display("%0d step from model pc %08h", env.ctl.cycle, env.model.pc);
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd4);
      start_cycle = env.ctl.cycle;
      while (!(env.ctl.halted && env.sb.commits > done_before) &&
             env.ctl.cycle - start_cycle < 20000)
        @(negedge env.ctl.clk);
      repeat (8) @(negedge env.ctl.clk);
      env.checks++;
      if (env.sb.commits != done_before + 1 || !env.ctl.halted) begin
        env.error($sformatf("a single step resolved %0d bundles, halted %0d",
                            env.sb.commits - done_before, env.ctl.halted));
        return;
      end
      steps++;
      if (env.model.pc == end_pc || env.ctl.fault) begin
        ended = 1;
        return;
      end
    end
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    env.sb.irq_check_off = 0;
    start_cycle = env.ctl.cycle;
    while (env.ctl.halted && env.ctl.cycle - start_cycle < 200) @(negedge env.ctl.clk);
    env.checks++;
    if (env.ctl.halted && env.model.pc != end_pc) env.error("the core did not resume");
  endtask

  task automatic icache_random_calls(int bundles, bit dma = 0, bit irq = 0);
    logic [31:0] ext_base = CALLS_EXT + 32'(4 * gen.range(0, 15));
    cas_prog itcm = new(cas_pkg::ITCM_BASE);
    cas_prog ext = new(ext_base);
    cas_prog past_end = new(CALLS_GAP - 32'd4);
    cas_prog routine = new(CALLS_ROUTINE);
    cas_fill fill;
    logic [31:0] end_pc;
    longint start_cycle;
    longint next_event;
    bit in_ext = 0;
    bit left_halt = 0;
    bit ended = 0;
    bit reached;
    int halts = 0;
    int steps = 0;
    int host_invalidations = 0;
    int weights[CHANNELS] = '{1, 2, 3, 4};
    desc_t descs[CHANNELS];
    longint line_drop[16];
    int irq_raised = 0;
    bit dma_started = 0;

    calls_made.delete();
    gen.mpu_random = 1;
    gen.prog = itcm;
    gen.s_history.delete();
    gen.v_history.delete();
    if (irq) begin
      // The interrupt handler also takes faults as the plain one does
      gen.prologue_irq();
      gen.mpu_prologue();
    end else begin
      gen.prologue();
    end
    // Two executable regions for the external code, with four denied lines
    // between them and denied lines after the second
    gen.mpu_region(6, CALLS_EXT, CALLS_GAP - 32'h40, 1, 3'b100, 24'o00000000);
    gen.mpu_region(7, CALLS_SECOND, CALLS_SECOND + 32'h80, 1, 3'b100, 24'o00000000);
    // The DMA's system memory, read and written in every domain
    if (dma)
      gen.mpu_region(8, SYSTEM_AREA, SYSTEM_AREA + 32'h4_0000 - 32'h40, 1, 3'b011, 24'o33333333);
    gen.qpp_start();
    for (int count = 0; count < bundles; count++) begin
      if (irq && gen.chance(3)) begin
        gen.flush_labels();
        gen.irq_reenable_bundle();
      end else if (gen.chance(12)) begin
        calls_special(itcm, ext, in_ext);
      end else begin
        gen.random_unit();
      end
    end
    gen.flush_labels();
    if (in_ext) begin
      calls_jump(ext, itcm.here());
      gen.prog = itcm;
    end
    itcm.label("end");
    itcm.one(cas_enc::j("J", 0));
    itcm.finish();
    ext.finish();
    gen.mpu_random = 0;
    env.checks++;
    if (ext.here() > CALLS_GAP - 32'h40)
      env.error($sformatf("the external part ends at %08h, past its region", ext.here()));

    // The bundle across the end of the first region, and the routine
    past_end.add(body_add(0));
    past_end.add(cas_enc::v0("VADD", 20, 20, 21));
    past_end.stop();
    past_end.finish();
    routine.one(body_add(1));
    routine.one(cas_enc::r("JR", 0, R_LINK, 0));
    routine.finish();

    fill = new(env, seed);
    env.load_random_data(gen);
    fill.dtcm(32'(4 * cas_gen::DATA_WORDS));
    env.load_program(itcm);
    env.load_program(ext);
    env.load_program(past_end);
    env.load_program(routine);
    fill.report("icache_random_calls");
    // Lines 0, 1, 3 and 5 of the second region fail; line 2 holds the routine
    env.sysmem.error_lines.delete();
    env.model.error_lines.delete();
    for (int line = 0; line < 6; line++) begin
      if (line == 2 || line == 4) continue;
      env.sysmem.error_lines[CALLS_SECOND[31:5]+27'(line)] = 1;
      env.model.error_lines[CALLS_SECOND[31:5]+27'(line)]  = 1;
    end
    env.sysmem.refill_forbid_base  = CALLS_GAP;
    env.sysmem.refill_forbid_limit = CALLS_SECOND;
    env.sysmem.refill_forbid_more.push_back('{CALLS_SECOND + 32'hC0, CALLS_SECOND + 32'h1000});
    env.sysmem.latency_min = 2;
    env.sysmem.latency_max = 40;
    env.icache_enable(1);
    if (dma) begin
      // A slower slave lets the DMA keep its reads out beside the refills
      env.sysmem.latency_min = 20;
      env.sysmem.latency_max = 60;
      dma_saturate(weights, descs);
    end

    if (irq) env.irq_used = 1;
    end_pc = itcm.addr_of("end");
    env.begin_run(itcm);
    start_cycle = env.ctl.cycle;
    next_event  = start_cycle + longint'(gen.range(40, 400));
    while (env.ctl.cycle - start_cycle < 100 * bundles + 200000) begin
      @(negedge env.ctl.clk);
      if (!env.ctl.halted) left_halt = 1;
      if (env.ctl.fault || (left_halt && env.ctl.halted)) break;
      // The channels start once the program has opened their system memory
      if (dma && !dma_started && env.model.rgn_user[8] != '0) begin
        foreach (descs[channel]) start_channel(channel);
        dma_started = 1;
      end
      if (env.ctl.cycle < next_event) continue;
      if (irq) begin
        for (int line = 0; line < 16; line++)
          if (env.model.irq_lines[line] && env.ctl.cycle >= line_drop[line]) env.set_line(line, 0);
      end
      if (irq && gen.chance(50)) begin
        int line = gen.range(0, 15);
        if (!env.model.irq_lines[line]) begin
          env.set_line(line, 1);
          line_drop[line] = env.ctl.cycle + longint'(gen.range(1, 300));
        end
        irq_raised++;
      end else if (gen.chance(30)) begin
        int stepped;
        calls_steps(end_pc, ended, stepped);
        halts++;
        steps += stepped;
        if (ended) break;
      end else begin
        if (gen.chance(30)) env.host.poke(env.SYS + 32'(cas_pkg::SYS_ICACHE_INV), 32'd1);
        else
          env.host.poke(env.SYS + 32'(cas_pkg::SYS_ICACHE_INV_ADDR),
                        ext.base + 32'(4 * gen.range(0, ext.words.size() - 1)));
        host_invalidations++;
      end
      next_event = env.ctl.cycle + longint'(gen.range(40, 400));
    end
    env.end_run(itcm, 100 * bundles + 200000, left_halt, reached);
    if (dma) begin
      env.checks++;
      if (!dma_started) env.error("the DMA channels were never started");
      dma_release("icache_random_calls", descs);
      if (reached) env.compare_state(32'h0, 32'(4 * cas_gen::DATA_WORDS));
    end else if (reached) begin
      env.compare_state(32'h0, env.model.dtcm_size);
    end
    env.sysmem.refill_forbid_base  = '0;
    env.sysmem.refill_forbid_limit = '0;
    env.sysmem.refill_forbid_more.delete();
    env.sysmem.error_lines.delete();
    env.model.error_lines.delete();

    // The run is what it is meant to be
    for (int index = env.sysmem.refills.size() - 4; index < env.sysmem.refills.size(); index++)
      if (index >= 0)
        $display("icache_random_calls: refill of %08h in cycle %0d", env.sysmem.refills[index].addr,
                 env.sysmem.refills[index].cycle);
    foreach (calls_made[kind]) $display("icache_random_calls: %0d x %s", calls_made[kind], kind);
    $display("icache_random_calls: %0d bundles and traps, %0d traps, %0d interrupts of %0d lines raised, %0d halts with %0d steps, %s",
             env.sb.commits, env.sb.traps, env.sb.irq_log.size(), irq_raised, halts, steps,
             $sformatf("%0d host invalidations, %0d refills", host_invalidations,
                       env.sysmem.refills.size()));
    env.checks++;
    if (!calls_made.exists("switch") || calls_made["switch"] < 10 || steps == 0)
      env.error("the run made fewer than 10 switches or no single step");
    env.checks++;
    if (irq && env.sb.irq_log.size() == 0) env.error("the run took no interrupt");
    foreach (env.sb.cause_count[cause])
      $display("icache_random_calls: cause %0d taken %0d times", cause, env.sb.cause_count[cause]);
    env.checks++;
    if (!env.sb.cause_count.exists(int'(cas_pkg::CAUSE_FETCH_ERROR)) ||
        !env.sb.cause_count.exists(int'(cas_pkg::CAUSE_FETCH_FAULT)))
      env.error("the run raised no FETCH_ERROR or no FETCH_FAULT");
  endtask

  // --------------------------------------------------------------------------
  // An invalidation while the refill of its line is held on the bus
  // --------------------------------------------------------------------------
  // The held refill finishes on the bus once the slave lets go, but its line
  // stays invalid, so the awaited line is read a second time.
  task automatic icache_inv_refill(bit all);
    cas_prog prog = frame();
    cas_prog ext = new(CODE_EXT + (all ? 32'h9000 : 32'hA000));
    int reads_of_line = 0;
    bit left_halt;
    bit reached;
    prog.li(R_JUMP, ext.base);
    prog.one(cas_enc::r("JR", 0, R_JUMP, 0));
    prog.label("back");
    finish(prog);
    for (int bundle = 0; bundle < 12; bundle++) ext.one(body_add(bundle));
    ext.li(R_JUMP, prog.addr_of("back"));
    ext.one(cas_enc::r("JR", 0, R_JUMP, 0));
    ext.finish();
    edge_data();
    env.load_program(prog);
    env.load_program(ext);
    env.icache_enable(1);
    env.sysmem.refill_hold = 1;
    env.begin_run(prog);
    for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
      @(negedge env.ctl.clk);
      if (env.sysmem.refills.size() != 0 && env.sysmem.refills[$].addr == ext.base) break;
    end
    repeat (50) @(negedge env.ctl.clk);
    if (all) env.host.poke(env.SYS + 32'(cas_pkg::SYS_ICACHE_INV), 32'd1);
    else env.host.poke(env.SYS + 32'(cas_pkg::SYS_ICACHE_INV_ADDR), ext.base + 32'h8);
    repeat (50) @(negedge env.ctl.clk);
    env.sysmem.refill_hold = 0;
    env.wait_stop(50000, left_halt);
    env.end_run(prog, 50000, left_halt, reached);
    if (reached) env.compare_state();
    foreach (env.sysmem.refills[index])
      if (env.sysmem.refills[index].addr == ext.base) reads_of_line++;
    env.expect_equal("reads of the invalidated line", reads_of_line, 2);
  endtask

  // --------------------------------------------------------------------------
  // ENABLE cleared by the host under a buffered external loop
  // --------------------------------------------------------------------------
  // Which bundle faults depends on where the core is when the write lands, so
  // the scoreboard stops at the write. The loop would run from the loop
  // buffer for 16,000 cycles, and the next bundle fetched after the write
  // must fault instead.
  task automatic icache_disable_host();
    cas_prog prog = frame();
    cas_prog ext = new(CODE_EXT + 32'hB000);
    logic [31:0] cause;
    logic [31:0] epc;
    bit seen = 0;
    prog.li(R_JUMP, ext.base);
    prog.one(cas_enc::r("JR", 0, R_JUMP, 0));
    prog.label("back");
    finish(prog);
    ext.add_ref(cas_enc::loopi(0, 0, 4000, 0), "loop_end", FIX_END);
    ext.stop();
    for (int bundle = 0; bundle < 4; bundle++) ext.one(body_add(bundle));
    ext.label("loop_end");
    ext.li(R_JUMP, prog.addr_of("back"));
    ext.one(cas_enc::r("JR", 0, R_JUMP, 0));
    ext.finish();
    edge_data();
    env.load_program(prog);
    env.load_program(ext);
    env.icache_enable(1);
    env.begin_run(prog);
    repeat (1500) @(negedge env.ctl.clk);
    env.sb.armed = 0;
    env.sb.quiet = 1;
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_ICACHE_CTRL), 32'd0);
    env.model.icache_enable = 0;
    repeat (300) @(negedge env.ctl.clk);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd1);
    repeat (100) @(negedge env.ctl.clk);
    env.host.peek(env.TRAP + 32'(cas_pkg::TRAP_CAUSE), cause);
    env.host.peek(env.TRAP + 32'(cas_pkg::TRAP_EPC), epc);
    env.expect_equal("cause after ENABLE was cleared under the loop", cause,
                     32'(cas_pkg::CAUSE_FETCH_FAULT));
    env.checks++;
    if (epc < ext.base + 4 || epc >= ext.addr_of("loop_end"))
      env.error($sformatf("FETCH_FAULT at %08h, outside the loop body", epc));
    env.sb.quiet = 0;
    $display("icache_disable_host: FETCH_FAULT at %08h within 300 cycles of the write", epc);
  endtask

  // --------------------------------------------------------------------------
  // DATA_ERROR taken while fetch waits on a held refill
  // --------------------------------------------------------------------------
  // A load of an uncorrectable half shares its bundle with the jump to
  // external code, so the error arrives while EX2 is empty and the refill of
  // the jump target is held. The entry must replace the awaited bundle.
  task automatic icache_wait_error();
    logic    [38:0] flips;
    logic    [31:0] word;
    logic    [31:0] epc;
    logic    [31:0] cause;
    logic    [31:0] tval;
    logic    [31:0] status;
    cas_prog        prog = new();
    cas_prog        ext = new(CODE_EXT + 32'hC000);
    bit             reached;
    ecc_setup();
    flips = two_flips();
    plant(9, flips, word);
    for (int bundle = 0; bundle < 8; bundle++) ext.one(body_add(bundle));
    ext.finish();
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();
    prog.label("handler");
    prog.add_ref(cas_enc::j("J", 0), "end", FIX_J);
    prog.stop();
    prog.label("start");
    prog.li(1, AREA + 32'd36);
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(R_SCRATCH, prog.addr_of("handler"));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    set_status(prog, 1);
    prog.li(R_JUMP, ext.base);
    prog.add(cas_enc::m_imm("LW", 6, 1, 0));
    prog.add(cas_enc::r("JR", 0, R_JUMP, 0));
    prog.stop();
    finish(prog);
    env.load_program(ext);
    env.icache_enable(1);
    env.sysmem.refill_hold = 1;
    run_free(prog, reached);
    trap_regs(epc, cause, tval, status);
    env.expect_equal("DATA_ERROR during a refill wait: TRAP_CAUSE", cause,
                     32'(cas_pkg::CAUSE_DATA_ERROR));
    env.expect_equal("DATA_ERROR during a refill wait: TRAP_EPC", epc, ext.base);
    env.expect_equal("DATA_ERROR during a refill wait: TRAP_TVAL", tval, AREA + 32'd36);
    env.sysmem.refill_hold = 0;
    $display("icache_wait_error: DATA_ERROR taken at %08h, TVAL %08h", epc, tval);

    // A block reset, then a program under the scoreboard from a clean state
    env.block_reset(8);
    smoke();
  endtask

  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "icache_timing": icache_timing();
      "icache_miss": icache_miss();
      "icache_stale": icache_stale();
      "icache_errors": icache_errors();
      "icache_miss_prefetch": icache_miss_prefetch();
      "icache_fault_order": icache_fault_order();
      "icache_mpu_wait": icache_mpu_wait();
      "icache_mpu_refill": icache_mpu_refill();
      "icache_random_calls": icache_random_calls(500);
      "icache_random_calls_dma": icache_random_calls(500, 1);
      "icache_random_calls_irq": icache_random_calls(500, 0, 1);
      "icache_wait": icache_wait();
      "icache_disable_handler": icache_disable_handler();
      "icache_core_reset": icache_core_reset();
      "icache_block_reset": icache_block_reset();
      "icache_dma_load": icache_dma_load();
      "icache_region_end": icache_region_end();
      "icache_random": icache_random(600);
      "icache_random_dma": icache_random(600, 1);
      "icache_inv_line_refill": icache_inv_refill(0);
      "icache_inv_all_refill": icache_inv_refill(1);
      "icache_disable_host": icache_disable_host();
      "icache_wait_error": icache_wait_error();
      default: super.run_test(name, known);
    endcase
  endtask
endclass

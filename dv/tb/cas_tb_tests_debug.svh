// ============================================================================
// cas_tb_tests_debug.svh : halt causes of the debug page
// ============================================================================
class cas_debug_tests extends cas_arb_tests;
  localparam logic [31:0] STATUS_RESET = 32'h1;
  localparam logic [31:0] STATUS_DEBUG = 32'h3;
  localparam logic [31:0] STATUS_STEP = 32'h5;
  localparam logic [31:0] STATUS_BREAK = 32'h7;
  localparam int BODY = 8;
  localparam int TRIPS = 1000;
  localparam int LONGEST_DELAY = 24;
  localparam int ROUNDS = 6;

  function new(cas_env env, int seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // A counted loop of single-syllable bundles, each adding its own step to
  // r21, so that the bundle at which the core stops shows in r21
  function logic [31:0] counted_loop(cas_prog prog, string label);
    logic [31:0] first;
    prog.li(21, 32'h0);
    prog.li(22, 32'h0);
    prog.add_ref(cas_enc::loopi(0, 0, TRIPS, 0), label, FIX_END);
    prog.stop();
    first = prog.here();
    for (int index = 0; index < BODY; index++) prog.one(cas_enc::i("ADDI", 21, 21, 1 + index));
    prog.label(label);
    prog.one(cas_enc::i("ADDI", 22, 22, 1));
    return first;
  endfunction

  task automatic set_break(logic [31:0] addr, bit enable);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_ADDR) + 32'h8, addr);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'(enable));
  endtask

  task automatic request(int bits);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'(bits));
  endtask

  task automatic wait_halted(int max_cycles);
    longint start_cycle = env.ctl.cycle;
    while (!env.ctl.halted && env.ctl.cycle - start_cycle < max_cycles) @(negedge env.ctl.clk);
    cycles(8);
  endtask

  // Status, DBG_PC and the model's next bundle
  task automatic expect_stop(string what, logic [31:0] status, logic [31:0] pc);
    logic [31:0] value;
    env.expect_equal($sformatf("%s: halted", what), env.ctl.halted, 1'b1);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal($sformatf("%s: DBG_STATUS", what), value, status);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
    env.expect_equal($sformatf("%s: DBG_PC", what), value, pc);
    env.expect_equal($sformatf("%s: model", what), env.model.pc, pc);
  endtask

  // A DBG_PC write that must leave the cause alone, then the model follows
  task automatic move_pc(string what, logic [31:0] pc, logic [31:0] status);
    logic [31:0] value;
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_PC), pc);
    env.model.pc = pc;
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal($sformatf("%s: DBG_STATUS after a DBG_PC write", what), value, status);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
    env.expect_equal($sformatf("%s: DBG_PC after a DBG_PC write", what), value, pc);
  endtask

  // --------------------------------------------------------------------------
  // Halt request and breakpoint at the same bundle
  // --------------------------------------------------------------------------
  // In a WFI wait the next bundle is known and the core executes nothing, so
  // a halt request stops it at a breakpoint address for certain. The sweep
  // then sends HALT at rising delays after RESUME, around the cycle in which
  // the loop comes back to the breakpoint. A stop with the halted pin still
  // low after the HALT write was answered was caused by the request, so it
  // must read DEBUG, also at the breakpoint. A stop with the pin high before
  // the write began left the request without effect and must read BREAK.
  task automatic debug_break_halt();
    cas_prog     prog;
    logic [31:0] after_wait;
    logic [31:0] target;
    logic [31:0] status;
    logic [31:0] pc;
    bit          seen;
    int          same_bundle = 0;
    int          other_bundle = 0;
    int          break_only = 0;
    int          unjudged = 0;
    prog = irq_frame(0);
    prog.one(cas_enc::wfi());
    after_wait = prog.here();
    prog.one(cas_enc::i("ADDI", 20, 20, 1));
    target = counted_loop(prog, "sweep_end");
    edge_data();
    start(prog);

    // Halt in the wait, with the breakpoint on the bundle after the WFI
    set_break(after_wait, 1);
    wait_waiting("debug_break_halt", STEP_CYCLES, seen);
    cycles(50);
    env.expect_equal("running in the WFI wait", env.ctl.halted, 1'b0);
    request(1);
    wait_halted(200);
    env.model.waiting = 0;
    expect_stop("HALT in WFI with a breakpoint on the next bundle", STATUS_DEBUG, after_wait);
    env.compare_state(32'h0, 32'h0, 0);

    // On into the loop, halted at the breakpoint on its first body bundle
    set_break(target, 1);
    request(2);
    wait_halted(2000);
    expect_stop("breakpoint in the loop", STATUS_BREAK, target);

    for (int trial = 0; trial < ROUNDS * (LONGEST_DELAY + 1); trial++) begin
      int     delay = trial % (LONGEST_DELAY + 1);
      longint write_start;
      longint write_end;
      longint halt_cycle = -1;
      string  what = $sformatf("HALT %0d cycles after RESUME", delay);
      fork
        begin
          longint start_cycle = env.ctl.cycle;
          while (env.ctl.halted && env.ctl.cycle - start_cycle < 500) @(negedge env.ctl.clk);
          while (!env.ctl.halted && env.ctl.cycle - start_cycle < 4000) @(negedge env.ctl.clk);
          halt_cycle = env.ctl.cycle;
        end
      join_none
      request(2);
      cycles(delay);
      write_start = env.ctl.cycle;
      request(1);
      write_end = env.ctl.cycle;
      wait (halt_cycle >= 0);
      cycles(8);
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), status);
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), pc);
      env.expect_equal($sformatf("%s: DBG_PC", what), pc, env.model.pc);
      env.checks++;
      if (halt_cycle > write_end) begin
        if (status !== STATUS_DEBUG)
          env.error($sformatf("%s: stopped by the request at %08h with DBG_STATUS %0h", what, pc,
                              status));
        if (pc == target) same_bundle++;
        else other_bundle++;
      end else if (halt_cycle <= write_start) begin
        if (status !== STATUS_BREAK || pc !== target)
          env.error($sformatf("%s: stopped before the request at %08h with DBG_STATUS %0h", what,
                              pc, status));
        break_only++;
      end else begin
        if (!(status == STATUS_BREAK && pc == target) && status !== STATUS_DEBUG)
          env.error($sformatf("%s: stopped at %08h with DBG_STATUS %0h", what, pc, status));
        unjudged++;
      end
    end
    $display("debug_break_halt: HALT at the breakpoint %0d, HALT elsewhere %0d, BREAK alone %0d,",
             same_bundle, other_bundle, break_only);
    $display("debug_break_halt: %0d stops within the HALT write, judged DEBUG or BREAK only",
             unjudged);
    env.checks++;
    if (same_bundle == 0) env.error("no HALT request stopped the core at the breakpoint");
    if (!env.model.loop_active[0]) env.error("the sweep loop ran out");
    env.compare_state(32'h0, 32'h0, 0);

    set_break(target, 0);
    request(2);
    run_to_end(prog, 100000);
  endtask

  // --------------------------------------------------------------------------
  // Cause kept across a DBG_PC write
  // --------------------------------------------------------------------------
  // One write under each cause, each time to another bundle of the loop, and
  // the core must go on from the written address.
  task automatic debug_pc_cause();
    cas_prog     prog = frame();
    logic [31:0] target;
    logic [31:0] value;
    edge_values(prog);
    target = counted_loop(prog, "loop_end");
    finish(prog);
    edge_data();
    env.load_program(prog);

    // RESET, before the first resume, which must start at the written address
    // and not at SYS_START_PC
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal("DBG_STATUS after the block reset", value, STATUS_RESET);
    env.model.start_pc = prog.base;
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_START_PC), prog.base);
    move_pc("RESET", prog.addr_of("start"), STATUS_RESET);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_ADDR), prog.addr_of("end"));
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL), 32'd1);
    env.sb.clear();
    env.sb.model   = env.model;
    env.sb.stop_pc = prog.addr_of("end");
    env.sb.armed   = 1;
    request(2);

    // DEBUG, from a halt request in the loop
    cycles(gen.range(100, 200));
    request(1);
    wait_halted(200);
    expect_stop("HALT", STATUS_DEBUG, env.model.pc);
    move_pc("DEBUG", target + 32'(4 * gen.range(1, BODY - 1)), STATUS_DEBUG);
    env.compare_state(32'h0, 32'h0, 0);

    // STEP, from the written address
    request(4);
    wait_halted(200);
    expect_stop("STEP after a DBG_PC write", STATUS_STEP, env.model.pc);
    move_pc("STEP", target + 32'(4 * gen.range(1, BODY - 1)), STATUS_STEP);
    request(4);
    wait_halted(200);
    expect_stop("second STEP after a DBG_PC write", STATUS_STEP, env.model.pc);
    env.compare_state(32'h0, 32'h0, 0);

    // BREAK, at the first body bundle
    set_break(target, 1);
    request(2);
    wait_halted(2000);
    expect_stop("breakpoint", STATUS_BREAK, target);
    move_pc("BREAK", target + 32'(4 * gen.range(1, BODY - 1)), STATUS_BREAK);
    request(2);
    wait_halted(2000);
    expect_stop("breakpoint after a DBG_PC write", STATUS_BREAK, target);
    env.compare_state(32'h0, 32'h0, 0);

    // A write of the address already there changes nothing either
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
    move_pc("BREAK, same address", value, STATUS_BREAK);

    set_break(target, 0);
    begin
      bit left_halt;
      bit reached;
      request(2);
      env.wait_stop(100000, left_halt);
      env.end_run(prog, 100000, left_halt, reached);
      if (reached) env.compare_state();
    end
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "debug_break_halt": debug_break_halt();
      "debug_pc_cause": debug_pc_cause();
      default: super.run_test(name, known);
    endcase
  endtask
endclass

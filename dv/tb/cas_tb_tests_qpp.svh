// ============================================================================
// cas_tb_tests_qpp.svh : QPP engine and VEXTR in V0 scenarios
// ============================================================================
class cas_qpp_tests extends cas_fft_tests;
  // K = 1,008 with f1 = 55 and f2 = 84, where E is not 0
  localparam int QPP_K = 1008;
  localparam int QPP_F1 = 55;
  localparam int QPP_F2 = 84;
  localparam logic [31:0] QPP_WINDOW = 32'h0000_8000;
  localparam logic [31:0] QPP_OTHER = 32'h0000_C000;
  localparam logic [31:0] QPP_TABLE = 32'h0000_1000;
  localparam logic [31:0] QPP_LOG = 32'h0000_2000;
  localparam int QPP_CLASS = 4;

  // Registers of the directed programs. The handler owns r22, r23, r25 and
  // r27 to r30, and r23 walks the fault log.
  localparam int R_TABLE = 1;
  localparam int R_BASE = 2;
  localparam int R_DESC = 3;
  localparam int R_CAUSE = 22;
  localparam int R_LOG = 23;
  localparam int R_TVAL = 25;
  localparam int V_INDEX = 30;
  localparam int V_STEP = 31;

  typedef struct {
    logic [31:0] base;
    int          k;
    int          e;
    int          p[8];
    int          h[8];
  } state_t;

  logic [31:0] table_words[$];
  int          table_entries;
  int          log_entries;

  function new(cas_env env, int seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Start values
  // --------------------------------------------------------------------------
  static function int modulo(longint value, int k);
    longint result = value % longint'(k);
    return int'((result < 0) ? result + k : result);
  endfunction

  static function state_t ascending(logic [31:0] base, int x, int k = QPP_K, int f1 = QPP_F1,
                                    int f2 = QPP_F2);
    state_t state;
    state.base = base;
    state.k    = k;
    state.e    = modulo(128 * longint'(f2), k);
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      longint index = x + lane_index;
      state.p[lane_index] = modulo(longint'(f1) * index + longint'(f2) * index * index, k);
      state.h[lane_index] = modulo(8 * f1 + 16 * longint'(f2) * index + 64 * f2, k);
    end
    return state;
  endfunction

  static function state_t stride(logic [31:0] base, int x, int k);
    state_t state;
    state.base = base;
    state.k    = k;
    state.e    = 0;
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      state.p[lane_index] = modulo(x + lane_index, k);
      state.h[lane_index] = 8;
    end
    return state;
  endfunction

  // --------------------------------------------------------------------------
  // Program pieces
  // --------------------------------------------------------------------------
  // The handler logs TVAL and CAUSE of every fault and TRAP at r23 and
  // returns to EPC plus r27. Each log entry is a traced load of the model's
  // value, so a wrong TVAL shows in the scoreboard as well as in the log.
  function cas_prog qpp_frame();
    cas_prog prog = new();
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();
    prog.label("handler");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVAL));
    prog.one(cas_enc::m_imm("LW", R_TVAL, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_CAUSE));
    prog.one(cas_enc::m_imm("LW", R_CAUSE, R_ADDR, 0));
    prog.one(cas_enc::m_imm("SW", R_TVAL, R_LOG, 1));
    prog.one(cas_enc::m_imm("SW", R_CAUSE, R_LOG, 1));
    prog.li(R_ADDR, env.TRAP);
    prog.one(cas_enc::m_imm("LW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::r("ADD", R_SCRATCH, R_SCRATCH, R_SKIP));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::rett());
    prog.label("start");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(R_SCRATCH, prog.addr_of("handler"));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_STATUS));
    prog.one(cas_enc::u("MOVI", R_SCRATCH, 1));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    prog.li(R_LOG, QPP_LOG);
    table_words.delete();
    table_entries = 0;
    log_entries   = 0;
    return prog;
  endfunction

  // Start values through the table, then the three setups in separate
  // bundles. Bits 15:13 of the table lanes and of the descriptor carry junk.
  function void setup(cas_prog prog, int engine, state_t state);
    logic [31:0] entry = QPP_TABLE + 32'(32 * table_entries);
    logic [127:0] indices;
    logic [127:0] steps;
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      indices[16*lane_index+:16] = {3'(lane_index + table_entries), 13'(state.p[lane_index])};
      steps[16*lane_index+:16]   = {3'(7 - lane_index), 13'(state.h[lane_index])};
    end
    for (int word = 0; word < 4; word++) table_words.push_back(indices[32*word+:32]);
    for (int word = 0; word < 4; word++) table_words.push_back(steps[32*word+:32]);
    table_entries++;
    prog.li(R_TABLE, entry);
    prog.one(cas_enc::m_imm("VLD", V_INDEX, R_TABLE, 1));
    prog.one(cas_enc::m_imm("VLD", V_STEP, R_TABLE, 0));
    prog.li(R_BASE, state.base);
    prog.li(R_DESC, {3'b110, 13'(state.e), 3'b011, 13'(state.k)});
    prog.one(cas_enc::qsetb(engine, R_BASE, R_DESC));
    prog.one(cas_enc::qsetp(engine, V_INDEX));
    prog.one(cas_enc::qseth(engine, V_STEP));
  endfunction

  // A bundle that faults, with r27 set to step over it
  function void faulting(cas_prog prog, logic [31:0] words[$]);
    prog.one(cas_enc::u("MOVI", R_SKIP, 4 * words.size()));
    foreach (words[index]) prog.add(words[index]);
    prog.stop();
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    log_entries++;
  endfunction

  // Readback of every engine field into v28, v29 and the pair r20, r21
  function void readback(cas_prog prog, int engine);
    prog.add(cas_enc::qgetp(28, engine));
    prog.add(cas_enc::qgetb(20, 1 - engine));
    prog.stop();
    prog.add(cas_enc::qgeth(29, engine));
    prog.add(cas_enc::qgetp(28, 1 - engine));
    prog.stop();
    prog.one(cas_enc::qgetb(20, engine));
  endfunction

  // --------------------------------------------------------------------------
  // Memory and debug
  // --------------------------------------------------------------------------
  // Element e of a block holds marker + e, and the other bytes random words
  task automatic load_block(logic [31:0] base, int k, int marker);
    logic [31:0] first = base & ~32'd3;
    logic [31:0] last = base + 32'(8 * k);
    logic [31:0] words[$];
    if (last > env.model.dtcm_size) last = env.model.dtcm_size;
    for (logic [31:0] addr = first; addr < last; addr += 4) words.push_back(gen.next());
    for (int element = 0; element < k; element++) begin
      logic [31:0] addr = base + 32'(8 * element) - first;
      logic [15:0] value = 16'(marker + element);
      words[addr>>2][8*addr[1:0]+:16] = value;
    end
    env.load_data(first, words);
  endtask

  task automatic load_tables();
    env.load_random_data(gen);
    if (table_words.size() > 0) env.load_data(QPP_TABLE, table_words);
  endtask

  function automatic logic [31:0] qpp_select(int index);
    return {18'd0, 2'd0, 3'd0, 5'(index), 1'b0, 3'(QPP_CLASS)};
  endfunction

  task automatic qpp_read(int index, output logic [31:0] value);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_REG_SEL), qpp_select(index));
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_REG_DATA), value);
  endtask

  // The model takes the write first, as for the other register classes
  task automatic qpp_write(int index, logic [31:0] value);
    env.model.qpp_debug_write(index, value);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_REG_SEL), qpp_select(index));
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_REG_DATA), value);
  endtask

  // Every debug word of both engines, the unused ones included
  task automatic compare_engines(string what);
    logic [31:0] value;
    for (int index = 0; index < 32; index++) begin
      qpp_read(index, value);
      env.expect_equal($sformatf("%s: Q%0d debug word %0d", what, index >> 4, index & 15), value,
                       env.model.qpp_debug_read(index));
    end
  endtask

  // Runs to the end, compares the state and the engines
  task automatic run_qpp(cas_prog prog, string what, int max_cycles = 400000);
    bit reached;
    finish(prog);
    load_tables();
    env.load_program(prog);
    env.run(prog, max_cycles, reached);
    if (reached) begin
      env.compare_state(32'h0, env.model.dtcm_size);
      compare_engines(what);
    end
  endtask

  // Faults seen against those the program planned
  task automatic expect_faults(string what, int causes[$]);
    env.expect_equal($sformatf("%s: faults taken", what), env.sb.traps, log_entries);
    expect_causes(causes);
  endtask

  // --------------------------------------------------------------------------
  // Flush cases
  // --------------------------------------------------------------------------
  // Mispredicted branches beside an access: not-hinted taken, hinted not
  // taken, and an indirect jump, with predicted ones between them. Q1 runs
  // K = 40 from x = 0, where a reload from the old committed copy gathers
  // elements 0, 13 and 6 again. Each branch bundle is followed by a readback
  // and a gather.
  task automatic qpp_flush_branch();
    cas_prog prog = qpp_frame();
    string forms[$] = '{"BNE", "BEQ.T", "JR", "BEQ", "BNE.T"};
    prog.li(10, 32'd1);
    prog.li(11, 32'd2);
    setup(prog, 0, ascending(QPP_WINDOW, 0));
    setup(prog, 1, ascending(QPP_OTHER, 0, 40, 3, 10));
    for (int round = 0; round < 3; round++) begin
      foreach (forms[index]) begin
        string label = $sformatf("target_%0d_%0d", round, index);
        int engine = (round + index) % 2;
        logic [31:0] jump_target;

        // The JR target is two bundles on: the JR bundle of three syllables
        // after the two bundles of the constant, then one ADDI
        if (forms[index] == "JR") begin
          jump_target = prog.here() + 32'd8 + 32'd12 + 32'd4;
          prog.li(12, jump_target);
          prog.add(cas_enc::r("JR", 0, 12, 0));
        end else begin
          prog.add_ref(cas_enc::b(forms[index], 10, 11, 0), label, FIX_B);
        end
        if (index % 2 == 0) prog.add(cas_enc::vldq(1 + index, engine));
        else prog.add(cas_enc::vstq(1 + index, engine, 0));
        prog.add(cas_enc::qgeth(8, 1 - engine));
        prog.stop();
        prog.one(cas_enc::i("ADDI", 13, 13, 1));
        prog.label(label);
        if (forms[index] == "JR" && prog.addr_of(label) != jump_target)
          $fatal(1, "qpp_flush_branch: JR target %08h is not the label", jump_target);
        prog.add(cas_enc::qgetp(9 + index, engine));
        prog.stop();
        prog.one(cas_enc::vldq(14 + index, engine));
      end
    end
    readback(prog, 0);
    readback(prog, 1);
    load_block(QPP_WINDOW, QPP_K, 16'h1000);
    load_block(QPP_OTHER, 40, 16'h2000);
    run_qpp(prog, "qpp_flush_branch");
  endtask

  // Engine restore in the bundle of the RETT. A TRAP saves the engine in the
  // handler, which then runs its own block through it and restores it. The
  // syllable in the RETT bundle rotates through QSETB, QSETP and QSETH.
  task automatic qpp_flush_rett();
    cas_prog prog = new();
    state_t main_state = ascending(QPP_WINDOW, 16);
    state_t handler_state = stride(QPP_OTHER, 0, 512);
    logic [31:0] handler;
    table_words.delete();
    table_entries = 0;
    log_entries   = 0;
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();

    // Handler: save, clobber, restore with one syllable beside RETT
    prog.label("handler");
    handler = prog.here();
    prog.one(cas_enc::qgetb(20, 0));
    prog.one(cas_enc::qgetp(24, 0));
    prog.one(cas_enc::qgeth(25, 0));
    setup(prog, 0, handler_state);
    prog.one(cas_enc::vldq(26, 0));
    prog.one(cas_enc::vstq(26, 0));
    prog.one(cas_enc::qgetb(18, 0));
    prog.add_ref(cas_enc::b("BEQ", 11, 12, 0), "restore_b", FIX_B);
    prog.stop();
    prog.add_ref(cas_enc::b("BEQ", 11, 13, 0), "restore_p", FIX_B);
    prog.stop();
    prog.one(cas_enc::qsetb(0, 20, 21));
    prog.one(cas_enc::qsetp(0, 24));
    prog.add(cas_enc::qseth(0, 25));
    prog.add(cas_enc::rett());
    prog.stop();
    prog.label("restore_b");
    prog.one(cas_enc::qsetp(0, 24));
    prog.one(cas_enc::qseth(0, 25));
    prog.add(cas_enc::rett());
    prog.add(cas_enc::qsetb(0, 20, 21));
    prog.stop();
    prog.label("restore_p");
    prog.one(cas_enc::qseth(0, 25));
    prog.one(cas_enc::qsetb(0, 20, 21));
    prog.add(cas_enc::qsetp(0, 24));
    prog.add(cas_enc::rett());
    prog.stop();

    // Main: three TRAPs between gathers, r11 choosing the restore
    prog.label("start");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(R_SCRATCH, handler);
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.li(12, 32'd1);
    prog.li(13, 32'd2);
    setup(prog, 0, main_state);
    for (int round = 0; round < 6; round++) begin
      prog.one(cas_enc::u("MOVI", 11, round % 3));
      prog.one(cas_enc::vldq(1 + round, 0));
      prog.one(cas_enc::trap(round));
      prog.one(cas_enc::qgetp(8 + round, 0));
      prog.add(cas_enc::vldq(14, 0));
      prog.add(cas_enc::qgeth(15, 1));
      prog.stop();
    end
    readback(prog, 0);
    load_block(QPP_WINDOW, QPP_K, 16'h3000);
    load_block(QPP_OTHER, 512, 16'h4000);
    run_qpp(prog, "qpp_flush_rett");
    env.expect_equal("qpp_flush_rett: TRAPs taken", env.sb.traps, 6);
  endtask

  // Gathers and scatters beside TRAP, then the readback and the next gather
  task automatic qpp_flush_trap();
    cas_prog prog = qpp_frame();
    setup(prog, 0, ascending(QPP_WINDOW, 100));
    setup(prog, 1, ascending(QPP_OTHER, 900, 1024, 31, 64));
    for (int round = 0; round < 8; round++) begin
      int engine = round % 2;
      prog.add(cas_enc::trap(round));
      if (round % 3 == 2) prog.add(cas_enc::vstq(round, engine));
      else prog.add(cas_enc::vldq(1 + round, engine));
      if (round % 4 == 1) prog.add(cas_enc::qgetb(16, 1 - engine));
      prog.stop();
      log_entries++;
      prog.one(cas_enc::qgetp(10 + round % 4, engine));
      prog.one(cas_enc::vldq(20 + round % 4, engine));
    end
    readback(prog, 0);
    readback(prog, 1);
    load_block(QPP_WINDOW, QPP_K, 16'h5000);
    load_block(QPP_OTHER, 1024, 16'h6000);
    run_qpp(prog, "qpp_flush_trap");
    expect_faults("qpp_flush_trap", '{8});
  endtask

  // --------------------------------------------------------------------------
  // Single step and debug writes
  // --------------------------------------------------------------------------
  // Halt at a breakpoint before a run of QPP bundles and step each one. The
  // engines are read through the debug port after every step.
  task automatic qpp_step();
    cas_prog prog = qpp_frame();
    logic [31:0] first;
    bit left_halt;
    setup(prog, 0, ascending(QPP_WINDOW, 500));
    setup(prog, 1, stride(QPP_OTHER, 8, 64));
    prog.li(10, 32'd5);
    first = prog.here();
    prog.one(cas_enc::vldq(1, 0));
    prog.add(cas_enc::vldq(2, 1));
    prog.add(cas_enc::qgetp(3, 0));
    prog.stop();
    prog.add(cas_enc::vstq(2, 0));
    prog.add(cas_enc::b("BNE", 10, 0, 3));
    prog.stop();
    prog.one(cas_enc::i("ADDI", 11, 11, 1));
    prog.add(cas_enc::qgeth(4, 1));
    prog.add(cas_enc::vldq(5, 0));
    prog.stop();
    prog.add(cas_enc::qsetp(0, 3));
    prog.add(cas_enc::trap(7));
    prog.stop();
    log_entries++;
    prog.one(cas_enc::vldq(6, 1));
    for (int index = 0; index < 4; index++) prog.one(cas_enc::vldq(7 + index, index % 2));
    readback(prog, 0);
    readback(prog, 1);
    finish(prog);
    load_tables();
    load_block(QPP_WINDOW, QPP_K, 16'h0100);
    load_block(QPP_OTHER, 64, 16'h7000);
    env.load_program(prog);
    env.begin_run(prog);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_ADDR) + 32'h8, first);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'd1);
    env.wait_stop(20000, left_halt);
    cycles(8);
    env.expect_equal("qpp_step: model at the breakpoint", env.model.pc, first);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'd0);
    compare_engines("qpp_step: at the breakpoint");
    for (int step = 0; step < 12; step++) begin
      int commits = env.sb.commits;
      bit qpp = env.model.holds_qpp(env.model.pc);
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd4);
      cycles(60);
      env.expect_equal($sformatf("qpp_step: bundles in step %0d", step), env.sb.commits - commits,
                       1);
      compare_engines($sformatf("qpp_step: after step %0d", step));
      if (qpp && env.coverage != null)
        env.coverage.sample_qpp_flush(cas_coverage::FLUSH_STEP);
    end
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    run_to_end(prog, 100000);
    compare_engines("qpp_step: at the end");
    expect_faults("qpp_step", '{8});
  endtask

  // Halt in a loop of gathers, write every word of both engines through the
  // debug port, resume and gather from the new state. Halts by request land
  // between accesses in flight as well.
  task automatic qpp_debug_write();
    cas_prog prog = qpp_frame();
    state_t written = ascending(QPP_OTHER, 300);
    logic [31:0] value;
    bit left_halt;
    setup(prog, 0, ascending(QPP_WINDOW, 0));
    setup(prog, 1, stride(QPP_OTHER, 0, 1024));
    prog.add_ref(cas_enc::loopi(0, 0, 1000, 0), "spin_end", FIX_END);
    prog.stop();
    prog.add(cas_enc::vldq(1, 0));
    prog.add(cas_enc::qgetp(2, 1));
    prog.stop();
    prog.add(cas_enc::vldq(3, 1));
    prog.add(cas_enc::qgeth(4, 0));
    prog.stop();
    prog.one(cas_enc::vstq(3, 0, 0));
    prog.label("spin_end");
    readback(prog, 0);
    readback(prog, 1);
    finish(prog);
    load_tables();
    load_block(QPP_WINDOW, QPP_K, 16'h0200);
    load_block(QPP_OTHER, 1024, 16'h0300);
    env.load_program(prog);
    env.begin_run(prog);

    // Halts in the loop, each compared and resumed
    for (int halt = 0; halt < 6; halt++) begin
      cycles(gen.range(20, 120));
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd1);
      cycles(50);
      env.expect_equal($sformatf("qpp_debug_write: halted %0d", halt), env.ctl.halted, 1'b1);
      compare_engines($sformatf("qpp_debug_write: halt %0d", halt));
      if (halt == 3) begin
        // New state for Q1 at K = 1,008 with E = 672, then junk in unused words
        qpp_write(16, written.base);
        qpp_write(17, {3'b111, 13'(written.e), 3'b101, 13'(written.k)});
        for (int pair = 0; pair < 4; pair++) begin
          qpp_write(18 + pair, {3'b010, 13'(written.p[2*pair+1]), 3'b001, 13'(written.p[2*pair])});
          qpp_write(22 + pair, {3'b100, 13'(written.h[2*pair+1]), 3'b110, 13'(written.h[2*pair])});
        end
        for (int index = 26; index < 32; index++) qpp_write(index, 32'hFFFF_FFFF);
        env.host.poke(env.DBG + 32'(cas_pkg::DBG_REG_SEL), {29'd0, 3'd5});
        env.host.poke(env.DBG + 32'(cas_pkg::DBG_REG_DATA), 32'h1234_5678);
        env.host.peek(env.DBG + 32'(cas_pkg::DBG_REG_DATA), value);
        env.expect_equal("qpp_debug_write: CLASS 5 reads 0", value, 32'd0);
        compare_engines("qpp_debug_write: after the writes");
      end
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    end
    env.wait_stop(400000, left_halt);
    repeat (8) @(negedge env.ctl.clk);
    env.sb.armed = 0;
    env.expect_equal("qpp_debug_write: model at the end", env.model.pc, prog.addr_of("end"));
    env.compare_state(32'h0, env.model.dtcm_size);
    compare_engines("qpp_debug_write: at the end");
  endtask

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Each faulting access is followed by a readback, so an engine that
  // advanced on a fault shows in the scoreboard.
  task automatic qpp_check_odd_base();
    cas_prog prog = qpp_frame();
    state_t state = ascending(QPP_WINDOW + 32'd1, 0);
    setup(prog, 0, state);
    faulting(prog, '{cas_enc::vldq(1, 0)});
    prog.one(cas_enc::qgetp(2, 0));
    faulting(prog, '{cas_enc::vstq(1, 0), cas_enc::qgetb(10, 1)});
    prog.one(cas_enc::qgetb(12, 0));

    // Odd BASE wins over an out-of-range lane
    prog.li(R_TABLE, 32'd5000);
    prog.one(cas_enc::v0("VBCAST", 3, R_TABLE, 0));
    prog.one(cas_enc::qsetp(0, 3));
    faulting(prog, '{cas_enc::vldq(1, 0)});

    // No enabled lane: no fault, the engine still advances
    prog.one(cas_enc::pmov(2, 0));
    prog.one(cas_enc::vldq(4, 0, 2));
    prog.one(cas_enc::qgetp(5, 0));
    prog.one(cas_enc::vstq(4, 0, 2));
    prog.one(cas_enc::qgetp(6, 0));

    // Even again
    setup(prog, 1, ascending(QPP_WINDOW, 8));
    prog.one(cas_enc::vldq(7, 1));
    prog.one(cas_enc::qgetp(8, 1));
    load_block(QPP_WINDOW, QPP_K + 1, 16'h0400);
    run_qpp(prog, "qpp_check_odd_base");
    expect_faults("qpp_check_odd_base", '{4});
  endtask

  // P at K, above K and at 8191, the lowest enabled offender, offenders
  // masked by predicate and tail, and an engine used before any setup
  task automatic qpp_check_range();
    cas_prog prog = qpp_frame();
    state_t state = ascending(QPP_WINDOW, 24);
    faulting(prog, '{cas_enc::vldq(1, 0)});
    faulting(prog, '{cas_enc::vstq(1, 1)});
    prog.one(cas_enc::qgetb(10, 1));
    for (int lane_index = 0; lane_index < 8; lane_index += 3) begin
      state_t bad = state;
      bad.p[lane_index] = (lane_index == 0) ? QPP_K : (lane_index == 3) ? 8191 : QPP_K + 77;
      if (lane_index == 3) bad.p[6] = QPP_K;
      setup(prog, lane_index % 2, bad);
      faulting(prog, '{cas_enc::vldq(2, lane_index % 2)});
      prog.one(cas_enc::qgetp(3, lane_index % 2));
      faulting(prog, '{cas_enc::vstq(2, lane_index % 2)});

      // The offending lanes disabled by the predicate
      prog.li(10, 32'(8'hFF & ~(8'h1 << lane_index) & ~8'h40));
      prog.one(cas_enc::pmov(3, 10));
      prog.one(cas_enc::vldq(4, lane_index % 2, 3));
      prog.one(cas_enc::qgetp(5, lane_index % 2));
    end
    state.p[7] = QPP_K + 1;
    setup(prog, 0, state);
    prog.add_ref(cas_enc::loopi(0, 1, 7, 0), "tail_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::vldq(6, 0));
    prog.label("tail_end");
    prog.one(cas_enc::qgetp(7, 0));
    load_block(QPP_WINDOW, QPP_K, 16'h0500);
    run_qpp(prog, "qpp_check_range");
    expect_faults("qpp_check_range", '{11});
  endtask

  // Repeated residues: equal indices, indices 8 apart, a K that is not a
  // multiple of 8, and the partner lane disabled
  task automatic qpp_check_residue();
    cas_prog prog = qpp_frame();
    state_t state = ascending(QPP_WINDOW, 200);
    state_t bad = state;
    bad.p[5] = bad.p[2];
    setup(prog, 0, bad);
    faulting(prog, '{cas_enc::vldq(1, 0)});
    prog.one(cas_enc::qgetp(2, 0));
    prog.li(10, 32'hFB);
    prog.one(cas_enc::pmov(4, 10));
    prog.one(cas_enc::vldq(3, 0, 4));
    prog.one(cas_enc::qgetp(2, 0));
    bad      = state;
    bad.p[7] = (bad.p[1] + 8 < QPP_K) ? bad.p[1] + 8 : bad.p[1] - 8;
    bad.p[4] = (bad.p[0] + 16 < QPP_K) ? bad.p[0] + 16 : bad.p[0] - 16;
    setup(prog, 1, bad);
    faulting(prog, '{cas_enc::vstq(1, 1)});
    prog.one(cas_enc::qgeth(2, 1));
    // K = 12 from index 6: lane 6 wraps to 0, the residue of lane 2 (8)
    setup(prog, 0, stride(QPP_OTHER, 6, 12));
    faulting(prog, '{cas_enc::vldq(5, 0), cas_enc::qgetp(6, 1)});
    prog.li(10, 32'h0F);
    prog.one(cas_enc::pmov(5, 10));
    prog.one(cas_enc::vldq(7, 0, 5));
    prog.one(cas_enc::qgetp(8, 0));
    load_block(QPP_WINDOW, QPP_K, 16'h0600);
    load_block(QPP_OTHER, 16, 16'h0700);
    run_qpp(prog, "qpp_check_residue");
    expect_faults("qpp_check_residue", '{11});
  endtask

  // Windows one byte past the DTCM end, ending on its last byte, starting in
  // the ITCM, and past 2^32
  task automatic qpp_check_dtcm_end();
    cas_prog prog = qpp_frame();
    logic [31:0] top = env.model.dtcm_size;
    logic [31:0] edge_base = top - 32'(8 * 64) + 32'd6;
    setup(prog, 0, stride(edge_base + 32'd2, 0, 64));
    faulting(prog, '{cas_enc::vldq(1, 0)});
    faulting(prog, '{cas_enc::vstq(1, 0)});
    prog.one(cas_enc::qgetp(2, 0));
    setup(prog, 1, stride(edge_base, 56, 64));
    prog.one(cas_enc::vldq(3, 1));
    prog.one(cas_enc::vstq(3, 1));
    prog.one(cas_enc::vldq(4, 1));
    prog.one(cas_enc::qgetp(5, 1));
    setup(prog, 0, ascending(cas_pkg::ITCM_BASE + 32'h100, 0));
    faulting(prog, '{cas_enc::vldq(6, 0)});
    setup(prog, 1, ascending(32'hFFFF_F000, 0));
    faulting(prog, '{cas_enc::vstq(6, 1), cas_enc::qgetb(10, 0)});
    prog.one(cas_enc::qgetb(12, 1));
    setup(prog, 0, ascending(top - 32'(8 * QPP_K) + 32'd8, 0));
    faulting(prog, '{cas_enc::vldq(7, 0)});
    prog.one(cas_enc::qgetp(8, 0));
    load_block(edge_base, 64, 16'h0800);
    run_qpp(prog, "qpp_check_dtcm_end");
    expect_faults("qpp_check_dtcm_end", '{5, 6});
  endtask

  function void region(cas_prog prog, int index, logic [31:0] base, logic [31:0] limit,
                       bit enable, logic [2:0] sup, logic [23:0] user);
    prog.li(R_ADDR, env.MPU + 32'h100 + 32'(16 * index));
    prog.li(19, {base[31:6], 5'd0, enable});
    prog.one(cas_enc::m_imm("SW", 19, R_ADDR, 1));
    prog.li(19, {limit[31:6], 6'd0});
    prog.one(cas_enc::m_imm("SW", 19, R_ADDR, 1));
    prog.li(19, {29'd0, sup});
    prog.one(cas_enc::m_imm("SW", 19, R_ADDR, 1));
    prog.li(19, {8'd0, user});
    prog.one(cas_enc::m_imm("SW", 19, R_ADDR, 0));
  endfunction

  // Region 0 the ITCM, regions 1 and 2 the DTCM below and above the split.
  // User domains may read and write the DTCM, which the host needs for the
  // final compare, and mpu_off turns the MPU off before it.
  function void mpu_setup(cas_prog prog, logic [31:0] split, bit enable_upper);
    logic [31:0] top = env.model.dtcm_size;
    region(prog, 0, cas_pkg::ITCM_BASE, cas_pkg::ITCM_BASE + cas_pkg::ITCM_SIZE - 32'd64, 1,
           3'b101, 24'o0);
    region(prog, 1, 32'h0, split - 32'd64, 1, 3'b011, 24'o33333333);
    region(prog, 2, split, top - 32'd64, enable_upper, 3'b011, 24'o33333333);
    prog.li(R_ADDR, env.MPU);
    prog.one(cas_enc::u("MOVI", R_SCRATCH, 1));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
  endfunction

  function void mpu_off(cas_prog prog);
    prog.li(R_ADDR, env.MPU);
    prog.one(cas_enc::m_imm("SW", 0, R_ADDR, 0));
  endfunction

  // A window over two granting regions is refused, one region holding it is
  // not, and with the MPU off the split does not matter
  task automatic qpp_check_mpu_split();
    cas_prog prog = qpp_frame();
    logic [31:0] split = QPP_WINDOW + 32'h1000;
    setup(prog, 0, ascending(QPP_WINDOW, 0));
    setup(prog, 1, stride(split - 32'h100, 0, 64));
    mpu_setup(prog, split, 1);
    faulting(prog, '{cas_enc::vldq(1, 0)});
    faulting(prog, '{cas_enc::vstq(1, 0)});
    faulting(prog, '{cas_enc::vldq(2, 1), cas_enc::qgetp(3, 0)});
    prog.one(cas_enc::qgetp(4, 1));

    // One region over the whole of both windows
    region(prog, 3, QPP_WINDOW - 32'h40, QPP_WINDOW + 32'h2000, 1, 3'b011, 24'o0);
    prog.one(cas_enc::vldq(5, 0));
    prog.one(cas_enc::vstq(5, 1));
    prog.one(cas_enc::qgetp(6, 0));

    // Region 3 off, then the MPU off
    region(prog, 3, QPP_WINDOW - 32'h40, QPP_WINDOW + 32'h2000, 0, 3'b011, 24'o0);
    faulting(prog, '{cas_enc::vldq(7, 1)});
    mpu_off(prog);
    prog.one(cas_enc::vldq(8, 1));
    prog.one(cas_enc::vstq(8, 0));
    prog.one(cas_enc::qgetp(9, 1));
    load_block(QPP_WINDOW, QPP_K, 16'h0900);
    run_qpp(prog, "qpp_check_mpu_split");
    expect_faults("qpp_check_mpu_split", '{5, 6});
  endtask

  // A window partly outside any enabled region, and one inside a region that
  // grants reads only
  task automatic qpp_check_mpu_denied();
    cas_prog prog = qpp_frame();
    logic [31:0] split = QPP_WINDOW + 32'h1000;
    setup(prog, 0, ascending(QPP_WINDOW, 64));
    setup(prog, 1, stride(QPP_WINDOW + 32'h100, 0, 32));
    mpu_setup(prog, split, 0);
    faulting(prog, '{cas_enc::vldq(1, 0)});
    faulting(prog, '{cas_enc::vstq(1, 0)});
    prog.one(cas_enc::vldq(2, 1));
    prog.one(cas_enc::vstq(2, 1));

    // Read-only region over all of Q0's window
    region(prog, 4, QPP_WINDOW, QPP_WINDOW + 32'h1FC0, 1, 3'b001, 24'o0);
    prog.one(cas_enc::vldq(3, 0));
    faulting(prog, '{cas_enc::vstq(3, 0)});
    prog.one(cas_enc::qgetp(4, 0));

    // The region grants only user domains, and the core is in supervisor mode
    region(prog, 4, QPP_WINDOW, QPP_WINDOW + 32'h1FC0, 1, 3'b000, 24'o77777777);
    faulting(prog, '{cas_enc::vldq(5, 0), cas_enc::qgeth(6, 1)});
    prog.one(cas_enc::qgeth(7, 0));
    mpu_off(prog);
    load_block(QPP_WINDOW, QPP_K, 16'h0A00);
    run_qpp(prog, "qpp_check_mpu_denied");
    expect_faults("qpp_check_mpu_denied", '{5, 6});
  endtask

  // The MPU shrinks and grows the region of one engine's window between its
  // accesses, and makes it read-only. The refused access leaves the engine,
  // so the gather after the regrowth reads the next elements in order. The
  // region below the window holds the table and the fault log.
  task automatic qpp_mpu_reprogram();
    cas_prog prog = qpp_frame();
    logic [31:0] top = env.model.dtcm_size;
    setup(prog, 0, ascending(QPP_WINDOW, 8));
    mpu_setup(prog, QPP_WINDOW, 1);
    for (int round = 0; round < 4; round++) begin
      prog.one(cas_enc::vldq(1 + round, 0));
      region(prog, 2, QPP_WINDOW, QPP_WINDOW + 32'h1000 + 32'(64 * round), 1, 3'b011,
             24'o33333333);
      faulting(prog, '{cas_enc::vldq(10, 0)});
      prog.one(cas_enc::qgetp(11, 0));
      region(prog, 2, QPP_WINDOW, top - 32'd64, 1, round[0] ? 3'b011 : 3'b001, 24'o33333333);
      if (round[0]) prog.one(cas_enc::vstq(1 + round, 0));
      else faulting(prog, '{cas_enc::vstq(1 + round, 0)});
      prog.one(cas_enc::vldq(5 + round, 0));
    end
    readback(prog, 0);
    mpu_off(prog);
    load_block(QPP_WINDOW, QPP_K, 16'h0B00);
    run_qpp(prog, "qpp_mpu_reprogram");
    expect_faults("qpp_mpu_reprogram", '{5, 6});
  endtask

  // --------------------------------------------------------------------------
  // Random programs
  // --------------------------------------------------------------------------
  function void qpp_shares(int qpp_default, int vextr_default);
    int share;
    gen.qpp_share      = $value$plusargs("qpp_share=%d", share) ? share : qpp_default;
    gen.vextr_v0_share = $value$plusargs("vextr_share=%d", share) ? share : vextr_default;
  endfunction

  task automatic qpp_random();
    qpp_shares(20, 5);
    random_program(400);
    compare_engines("qpp_random");
    report_qpp("qpp_random");
  endtask

  task automatic qpp_random_irq();
    qpp_shares(20, 5);
    random_irq(400);
    compare_engines("qpp_random_irq");
    report_qpp("qpp_random_irq");
  endtask

  task automatic qpp_random_mpu();
    qpp_shares(20, 5);
    gen.mpu_random = 1;
    random_program(400);
    compare_engines("qpp_random_mpu");
    report_qpp("qpp_random_mpu");
  endtask

  task automatic vextr_v0();
    qpp_shares(0, 40);
    random_program(400);
  endtask

  function void report_qpp(string what);
    string text = "";
    foreach (gen.qpp_faults[cause]) text = {text, $sformatf(" cause %0d: %0d", cause,
                                                            gen.qpp_faults[cause])};
    $display("%s: %0d accesses placed,%s", what, gen.qpp_accesses, text);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "qpp_flush_branch": qpp_flush_branch();
      "qpp_flush_rett": qpp_flush_rett();
      "qpp_flush_trap": qpp_flush_trap();
      "qpp_step": qpp_step();
      "qpp_debug_write": qpp_debug_write();
      "qpp_check_odd_base": qpp_check_odd_base();
      "qpp_check_range": qpp_check_range();
      "qpp_check_residue": qpp_check_residue();
      "qpp_check_dtcm_end": qpp_check_dtcm_end();
      "qpp_check_mpu_split": qpp_check_mpu_split();
      "qpp_check_mpu_denied": qpp_check_mpu_denied();
      "qpp_mpu_reprogram": qpp_mpu_reprogram();
      "qpp_random": qpp_random();
      "qpp_random_irq": qpp_random_irq();
      "qpp_random_mpu": qpp_random_mpu();
      "vextr_v0": vextr_v0();
      "random", "random_long", "random_mpu", "random_irq", "vvacs_random", "vvacs_random_irq",
          "vfft4_random", "vfft4_random_irq": begin
        super.run_test(name, known);
        compare_engines(name);
      end
      default: super.run_test(name, known);
    endcase
  endtask
endclass

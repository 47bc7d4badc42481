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
  // Expected state apart from the model
  // --------------------------------------------------------------------------
  // The corner tests keep their own copy of both engines, of the halfwords
  // they gather and write and of the registers they check, with the update of
  // ISA section 5.5.1 written out again. The copy is stepped in program order
  // while the program is built, or by the bench where a debug write falls
  // between two accesses.
  localparam logic [31:0] QPP_RESULT = 32'h0000_3000;

  state_t       shadow    [2];
  logic [ 15:0] shadow_mem[logic [31:0]];
  logic [ 15:0] shadow_out[logic [31:0]];
  logic [127:0] shadow_v  [int];
  logic [ 31:0] shadow_r  [int];

  function void shadow_clear();
    shadow_mem.delete();
    shadow_out.delete();
    shadow_v.delete();
    shadow_r.delete();
    for (int engine = 0; engine < 2; engine++) begin
      shadow[engine].base = '0;
      shadow[engine].k    = 0;
      shadow[engine].e    = 0;
      for (int lane_index = 0; lane_index < 8; lane_index++) begin
        shadow[engine].p[lane_index] = 0;
        shadow[engine].h[lane_index] = 0;
      end
    end
  endfunction

  static function state_t advance(state_t state);
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      int index_sum = state.p[lane_index] + state.h[lane_index];
      int step_sum = state.h[lane_index] + state.e;
      if (index_sum >= state.k) index_sum -= state.k;
      if (step_sum >= state.k) step_sum -= state.k;
      state.p[lane_index] = index_sum % 8192;
      state.h[lane_index] = step_sum % 8192;
    end
    return state;
  endfunction

  static function logic [31:0] lane_word(logic [127:0] value, int lane_index);
    return {{16{value[16*lane_index+15]}}, value[16*lane_index+:16]};
  endfunction

  function void shadow_block(logic [31:0] base, int k, int marker);
    for (int element = 0; element < k; element++)
      shadow_mem[base + 32'(8 * element)] = 16'(marker + element);
  endfunction

  function void shadow_gather(int vt, int engine, logic [7:0] mask = 8'hFF);
    logic [127:0] value = shadow_v.exists(vt) ? shadow_v[vt] : '0;
    bit known = shadow_v.exists(vt) || mask == 8'hFF;
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      logic [31:0] addr = shadow[engine].base + 32'(8 * shadow[engine].p[lane_index]);
      if (!mask[lane_index]) continue;
      if (shadow_mem.exists(addr)) value[16*lane_index+:16] = shadow_mem[addr];
      else known = 0;
    end
    if (known) shadow_v[vt] = value;
    else shadow_v.delete(vt);
    shadow[engine] = advance(shadow[engine]);
  endfunction

  function void shadow_write(logic [31:0] addr, int vt, int lane_index);
    if (shadow_v.exists(vt)) begin
      shadow_mem[addr] = shadow_v[vt][16*lane_index+:16];
      shadow_out[addr] = shadow_v[vt][16*lane_index+:16];
    end else begin
      shadow_mem.delete(addr);
      shadow_out.delete(addr);
    end
  endfunction

  function void shadow_scatter(int vt, int engine, logic [7:0] mask = 8'hFF);
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      if (mask[lane_index])
        shadow_write(shadow[engine].base + 32'(8 * shadow[engine].p[lane_index]), vt, lane_index);
    end
    shadow[engine] = advance(shadow[engine]);
  endfunction

  // VST of eight lanes at addr
  function void shadow_store(int vt, logic [31:0] addr, logic [7:0] mask = 8'hFF);
    for (int lane_index = 0; lane_index < 8; lane_index++)
      if (mask[lane_index]) shadow_write(addr + 32'(2 * lane_index), vt, lane_index);
  endfunction

  function void shadow_qgetp(int vt, int engine);
    logic [127:0] value = '0;
    for (int lane_index = 0; lane_index < 8; lane_index++)
      value[16*lane_index+:16] = 16'(shadow[engine].p[lane_index]);
    shadow_v[vt] = value;
  endfunction

  function void shadow_qgeth(int vt, int engine);
    logic [127:0] value = '0;
    for (int lane_index = 0; lane_index < 8; lane_index++)
      value[16*lane_index+:16] = 16'(shadow[engine].h[lane_index]);
    shadow_v[vt] = value;
  endfunction

  function void shadow_base(int engine, logic [31:0] base, logic [31:0] descriptor);
    shadow[engine].base = base;
    shadow[engine].k    = int'(descriptor[12:0]);
    shadow[engine].e    = int'(descriptor[28:16]);
  endfunction

  // A vector constant through the table, in a slot of a setup entry's size
  function void constant(cas_prog prog, int vd, logic [127:0] value);
    logic [31:0] entry = QPP_TABLE + 32'(32 * table_entries);
    for (int word = 0; word < 4; word++) table_words.push_back(value[32*word+:32]);
    for (int word = 0; word < 4; word++) table_words.push_back(32'd0);
    table_entries++;
    prog.li(R_TABLE, entry);
    prog.one(cas_enc::m_imm("VLD", vd, R_TABLE, 0));
    shadow_v[vd] = value;
  endfunction

  // Debug words of both engines against the copy, in the layout of the
  // Interface Specification (DBG page, CLASS 4)
  task automatic compare_shadow(string what);
    logic [31:0] value;
    for (int engine = 0; engine < 2; engine++) begin
      state_t state = shadow[engine];
      logic [31:0] words[10];
      words[0] = state.base;
      words[1] = {3'd0, 13'(state.e), 3'd0, 13'(state.k)};
      for (int pair = 0; pair < 4; pair++) begin
        words[2+pair] = {3'd0, 13'(state.p[2*pair+1]), 3'd0, 13'(state.p[2*pair])};
        words[6+pair] = {3'd0, 13'(state.h[2*pair+1]), 3'd0, 13'(state.h[2*pair])};
      end
      foreach (words[index]) begin
        qpp_read(16 * engine + index, value);
        env.expect_equal($sformatf("%s: Q%0d debug word %0d, test's copy", what, engine, index),
                         value, words[index]);
      end
    end
  endtask

  // Registers and written halfwords against the copy, with the core halted
  task automatic compare_expected(string what);
    logic [31:0] value;
    foreach (shadow_v[vd]) begin
      for (int word = 0; word < 4; word++) begin
        env.reg_read(1, vd, word, value);
        env.expect_equal($sformatf("%s: v%0d word %0d, test's copy", what, vd, word), value,
                         shadow_v[vd][32*word+:32]);
      end
    end
    foreach (shadow_r[rd]) begin
      env.reg_read(0, rd, 0, value);
      env.expect_equal($sformatf("%s: r%0d, test's copy", what, rd), value, shadow_r[rd]);
    end
    foreach (shadow_out[addr]) begin
      env.host.peek({addr[31:2], 2'b00}, value);
      env.expect_equal($sformatf("%s: halfword %08h, test's copy", what, addr),
                       value[16*addr[1]+:16], shadow_out[addr]);
    end
  endtask

  // run_qpp, then the copy
  task automatic run_corner(cas_prog prog, string what);
    run_qpp(prog, what);
    if (env.ctl.halted && !env.ctl.fault) begin
      compare_shadow(what);
      compare_expected(what);
    end else begin
      env.error($sformatf("%s: the core is not halted for the final compare", what));
    end
  endtask

  // --------------------------------------------------------------------------
  // VEXTR in V0 with its lane disabled
  // --------------------------------------------------------------------------
  // The lane is disabled by a predicate, by a predicate written in the bundle
  // before and by a tail mask, and each VEXTR shares its bundle with V1 and
  // scalar writes. A disabled VEXTR writes nothing, so its readers see the
  // old value and a load of the same register in the bundle before keeps its
  // result.
  task automatic vextr_v0_mask();
    cas_prog prog = qpp_frame();
    logic [127:0] source = {
      16'h0042, 16'hC350, 16'h8000, 16'h0005, 16'hFFFF, 16'h7FFF, 16'h8001, 16'h1234
    };
    logic [127:0] loaded = {64'd0, 32'hA5A5_0002, 32'h5A5A_0001};
    shadow_clear();
    constant(prog, 3, source);
    constant(prog, 4, loaded);
    prog.li(10, 32'h1111_2222);
    prog.li(15, 32'h3333_4444);
    prog.li(19, 32'h5555_6666);
    prog.li(4, 32'h9999_0000);
    prog.li(7, 32'h0000_4000);
    prog.li(5, 32'hBF);
    prog.one(cas_enc::pmov(2, 5));
    prog.li(6, 32'h40);
    prog.one(cas_enc::pmov(4, 6));

    // Lane 6 off by p2, beside a V1 VEXTR, a MOVI and a load
    prog.add(cas_enc::u("MOVI", 11, 77));
    prog.add(cas_enc::m_imm("LW", 12, R_TABLE, 0));
    prog.add(cas_enc::v0("VEXTR", 10, 3, 0, 6, 2));
    prog.add(cas_enc::v1("VEXTR", 13, 3, 0, 1, 2));
    prog.stop();
    prog.one(cas_enc::r("OR", 14, 10, 10));
    prog.one(cas_enc::r("ADD", 16, 10, 11));
    shadow_r[10] = 32'h1111_2222;
    shadow_r[11] = 32'd77;
    shadow_r[12] = loaded[31:0];
    shadow_r[13] = lane_word(source, 1);
    shadow_r[14] = 32'h1111_2222;
    shadow_r[16] = 32'h1111_2222 + 32'd77;

    // Lane 6 on by p4, beside a V1 add and a store
    prog.add(cas_enc::u("MOVI", 17, -5));
    prog.add(cas_enc::v0("VEXTR", 15, 3, 0, 6, 4));
    prog.add(cas_enc::v1("VADD", 8, 3, 3, 0, 4));
    prog.add(cas_enc::m_imm("SW", 13, 7, 0));
    prog.stop();
    prog.one(cas_enc::r("OR", 18, 15, 15));
    shadow_r[15] = lane_word(source, 6);
    shadow_r[17] = 32'hFFFF_FFFB;
    shadow_r[18] = lane_word(source, 6);
    shadow_out[32'h4000] = source[31:16];
    shadow_out[32'h4002] = 16'hFFFF;

    // p5 written in the bundle before, off and then on
    prog.one(cas_enc::u("MOVI", 8, 0));
    prog.one(cas_enc::pmov(5, 8));
    prog.add(cas_enc::v0("VEXTR", 19, 3, 0, 0, 5));
    prog.add(cas_enc::u("MOVI", 2, 33));
    prog.stop();
    prog.one(cas_enc::r("OR", 24, 19, 19));
    prog.one(cas_enc::pmov(5, 6));
    prog.one(cas_enc::v0("VEXTR", 9, 3, 0, 6, 5));
    shadow_r[19] = 32'h5555_6666;
    shadow_r[2]  = 32'd33;
    shadow_r[24] = 32'h5555_6666;
    shadow_r[9]  = lane_word(source, 6);

    // A load followed at once by a VEXTR of its register, off and on
    prog.one(cas_enc::m_imm("LW", 20, R_TABLE, 1));
    prog.one(cas_enc::v0("VEXTR", 20, 3, 0, 6, 2));
    prog.one(cas_enc::m_imm("LW", 21, R_TABLE, 0));
    prog.one(cas_enc::v0("VEXTR", 21, 3, 0, 2, 2));
    prog.one(cas_enc::r("ADD", 26, 20, 21));
    shadow_r[20] = loaded[31:0];
    shadow_r[21] = lane_word(source, 2);
    shadow_r[26] = loaded[31:0] + lane_word(source, 2);

    // Tail of 5 lanes: lane 6 off, lane 4 on
    prog.one(cas_enc::u("MOVI", 31, 0));
    prog.add_ref(cas_enc::loopi(0, 1, 5, 0), "vextr_tail", FIX_END);
    prog.stop();
    prog.add(cas_enc::v0("VEXTR", 4, 3, 0, 6));
    prog.add(cas_enc::v1("VEXTR", 28, 3, 0, 4));
    prog.add(cas_enc::i("ADDI", 31, 31, 1));
    prog.stop();
    prog.label("vextr_tail");
    prog.one(cas_enc::r("OR", 5, 4, 4));
    shadow_r[4]  = 32'h9999_0000;
    shadow_r[28] = lane_word(source, 4);
    shadow_r[31] = 32'd1;
    shadow_r[5]  = 32'h9999_0000;
    run_corner(prog, "vextr_v0_mask");
    env.expect_equal("vextr_v0_mask: traps", env.sb.traps, 0);
  endtask

  // --------------------------------------------------------------------------
  // QPP syllables skipped
  // --------------------------------------------------------------------------
  // Taken branches, jumps and loops of count 0 skip bundles of QPP syllables,
  // and accesses run with no lane enabled, on an engine whose BASE would
  // fault as well. Setups and readbacks take no predicate, so a pred field
  // on them is illegal (ISA sections 3 and 5.5.2). After each skip the engine
  // is read back and gathered from, and v20 and v21, written only in skipped
  // bundles, must keep their reset value.
  task automatic qpp_skip();
    cas_prog prog = qpp_frame();
    state_t first = ascending(QPP_WINDOW, 0);
    state_t second = ascending(QPP_OTHER, 0, 40, 3, 10);
    string forms[$] = '{"BNE", "BNE.T", "J", "JR", "CALLR", "BGE"};
    logic [31:0] skipped[3][$];
    shadow_clear();
    load_block(QPP_WINDOW, QPP_K, 16'h1300);
    load_block(QPP_OTHER, 40, 16'h2300);
    shadow_block(QPP_WINDOW, QPP_K, 16'h1300);
    shadow_block(QPP_OTHER, 40, 16'h2300);
    prog.li(10, 32'd1);
    prog.li(11, 32'd2);
    setup(prog, 0, first);
    setup(prog, 1, second);
    shadow[0] = first;
    shadow[1] = second;
    prog.li(4, QPP_OTHER + 32'd1);
    prog.li(5, 32'h0007_0063);
    constant(prog, 22, {8{16'd5000}});

    // Branch shadows, three bundles each
    skipped[0] = '{cas_enc::vldq(20, 0), cas_enc::qsetb(1, 4, 5), cas_enc::vstq(21, 0)};
    skipped[1] = '{cas_enc::qsetp(1, 22), cas_enc::vldq(20, 1), cas_enc::qseth(0, 22)};
    skipped[2] = '{cas_enc::vstq(21, 1), cas_enc::qsetb(0, 4, 5), cas_enc::vldq(20, 0)};
    foreach (forms[index]) begin
      string target = $sformatf("skip_%0d", index);
      int engine = index % 2;
      logic [31:0] jump_target = '0;
      case (forms[index])
        "JR", "CALLR": begin
          jump_target = prog.here() + 32'd8 + 32'd4 + 32'd12;
          prog.li(12, jump_target);
          prog.one(cas_enc::r(forms[index], 0, 12, 0));
        end
        "J": prog.add_ref(cas_enc::j("J", 0), target, FIX_J);
        "BGE": prog.add_ref(cas_enc::b("BGE", 11, 10, 0), target, FIX_B);
        default: prog.add_ref(cas_enc::b(forms[index], 10, 11, 0), target, FIX_B);
      endcase
      if (forms[index] != "JR" && forms[index] != "CALLR") prog.stop();
      foreach (skipped[index%3][word]) prog.one(skipped[index%3][word]);
      prog.label(target);
      if (jump_target != 0 && prog.addr_of(target) != jump_target)
        $fatal(1, "qpp_skip: %s target %08h is not the label", forms[index], jump_target);
      prog.add(cas_enc::qgetp(8 + index, engine));
      prog.add(cas_enc::qgeth(28, 1 - engine));
      prog.stop();
      prog.one(cas_enc::vldq(14 + index, engine));
      shadow_qgetp(8 + index, engine);
      shadow_gather(14 + index, engine);
    end

    // Loop bodies skipped by a count of 0, by LOOPI and by an element LOOPR
    prog.add_ref(cas_enc::loopi(0, 0, 0, 0), "skip_loopi", FIX_END);
    prog.stop();
    prog.one(cas_enc::vldq(20, 0));
    prog.one(cas_enc::vstq(21, 1));
    prog.label("skip_loopi");
    prog.one(cas_enc::u("MOVI", 15, 0));
    for (int index = 0; index < 3; index++) prog.one(cas_enc::i("ADDI", 13, 13, 1));
    prog.add_ref(cas_enc::loopr(1, 1, 15, 0), "skip_loopr", FIX_END);
    prog.stop();
    prog.one(cas_enc::qsetb(0, 4, 5));
    prog.one(cas_enc::vldq(20, 1));
    prog.label("skip_loopr");
    prog.one(cas_enc::qgetp(26, 0));
    shadow_qgetp(26, 0);

    // No lane enabled by a predicate written in the bundle before
    constant(prog, 23, {16'h7007, 16'h6006, 16'h5005, 16'h4004, 16'h3003, 16'h2002, 16'h1001,
                        16'h0000});
    constant(prog, 24, {8{16'h0BAD}});
    constant(prog, 25, {16'hE777, 16'hE666, 16'hE555, 16'hE444, 16'hE333, 16'hE222, 16'hE111,
                        16'hE000});
    prog.li(16, 32'd0);
    prog.one(cas_enc::pmov(3, 16));
    prog.one(cas_enc::vldq(23, 0, 3));
    prog.one(cas_enc::vstq(23, 1, 3));
    prog.one(cas_enc::v0("VCMPLT", 4, 24, 24));
    prog.one(cas_enc::vldq(24, 1, 4));
    shadow_gather(23, 0, 8'h00);
    shadow_scatter(23, 1, 8'h00);
    shadow_gather(24, 1, 8'h00);

    // The same on Q1 with an odd BASE, which no check may see
    prog.one(cas_enc::qsetb(1, 4, R_DESC));
    prog.one(cas_enc::vldq(24, 1, 3));
    prog.one(cas_enc::vstq(24, 1, 4));
    prog.one(cas_enc::qsetb(1, R_BASE, R_DESC));
    shadow[1].base = QPP_OTHER + 32'd1;
    shadow_gather(24, 1, 8'h00);
    shadow_scatter(24, 1, 8'h00);
    shadow[1].base = QPP_OTHER;

    // Some lanes on, then a gather over the scattered elements
    prog.li(17, 32'h5A);
    prog.one(cas_enc::pmov(5, 17));
    prog.one(cas_enc::vldq(25, 0, 5));
    prog.one(cas_enc::vstq(25, 1, 5));
    prog.one(cas_enc::vldq(27, 1));
    shadow_gather(25, 0, 8'h5A);
    shadow_scatter(25, 1, 8'h5A);
    shadow_gather(27, 1);

    // A pred field on setups and readbacks, one naming a predicate written
    // in the bundle before, and one beside a VLDQ that must not commit
    faulting(prog, '{cas_enc::q("QSETP", 22, 0, 0, 0, 3)});
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::pmov(6, 17));
    prog.one(cas_enc::q("QSETB", 0, 4, R_DESC, 1, 6));
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    log_entries++;
    faulting(prog, '{cas_enc::q("QGETP", 9, 0, 0, 1, 2)});
    faulting(prog, '{cas_enc::q("QSETH", 22, 0, 0, 0, 7), cas_enc::vldq(20, 1)});
    prog.one(cas_enc::vldq(18, 0));
    shadow_gather(18, 0);
    readback(prog, 0);
    readback(prog, 1);
    run_corner(prog, "qpp_skip");
    expect_faults("qpp_skip", '{1});
  endtask

  // --------------------------------------------------------------------------
  // Gathers and scatters in hardware loops
  // --------------------------------------------------------------------------
  // P and H of both engines, each loop overwriting the last
  function void loop_readback(cas_prog prog);
    prog.add(cas_enc::qgetp(12, 0));
    prog.add(cas_enc::qgeth(13, 1));
    prog.stop();
    prog.add(cas_enc::qgeth(14, 0));
    prog.add(cas_enc::qgetp(15, 1));
    prog.stop();
  endfunction

  // Five loops, all short enough for the loop buffer, each gathering through
  // one engine, storing the gathered vector at r4 and scattering through the
  // other: LOOPI of 12 trips, LOOPR of 9, an element LOOPI of 13 elements
  // (tail of 5 lanes), an element LOOPR of 5 whose count is written in the
  // bundle before the setup, so its only trip is a tail, and a LOOPI of 3
  // around an element LOOPR of 11 (tail of 3 lanes) ending on one bundle.
  // Both engines are read back after each loop.
  task automatic qpp_loop();
    cas_prog prog = qpp_frame();
    state_t first = ascending(QPP_WINDOW, 0);
    state_t second = stride(QPP_OTHER, 0, 1024);
    logic [31:0] result = QPP_RESULT;
    shadow_clear();
    load_block(QPP_WINDOW, QPP_K, 16'h1500);
    load_block(QPP_OTHER, 1024, 16'h2500);
    shadow_block(QPP_WINDOW, QPP_K, 16'h1500);
    shadow_block(QPP_OTHER, 1024, 16'h2500);
    setup(prog, 0, first);
    setup(prog, 1, second);
    shadow[0] = first;
    shadow[1] = second;
    constant(prog, 9, {16'h0700, 16'h0600, 16'h0500, 16'h0400, 16'h0300, 16'h0200, 16'h0100,
                       16'h8000});
    constant(prog, 5, {8{16'h5555}});
    constant(prog, 6, {8{16'h6666}});
    constant(prog, 7, {8{16'h7777}});
    prog.one(cas_enc::u("MOVI", 14, 9));
    prog.one(cas_enc::u("MOVI", 16, 11));
    prog.li(4, result);

    // LOOPI of 12 trips, with a V1 add between the gather and the scatter
    prog.add_ref(cas_enc::loopi(0, 0, 12, 0), "loop_plain", FIX_END);
    prog.stop();
    prog.add(cas_enc::vldq(1, 0));
    prog.add(cas_enc::i("ADDI", 13, 13, 1));
    prog.stop();
    prog.add(cas_enc::m_imm("VST", 1, 4, 1));
    prog.add(cas_enc::v1("VADD", 2, 1, 9));
    prog.stop();
    prog.one(cas_enc::vstq(2, 1));
    prog.label("loop_plain");
    loop_readback(prog);
    for (int trip = 0; trip < 12; trip++) begin
      logic [127:0] sum;
      shadow_gather(1, 0);
      shadow_store(1, result);
      result += 32'd16;
      for (int lane_index = 0; lane_index < 8; lane_index++)
        sum[16*lane_index+:16] = shadow_v[1][16*lane_index+:16] + shadow_v[9][16*lane_index+:16];
      shadow_v[2] = sum;
      shadow_scatter(2, 1);
    end

    // LOOPR of 9 trips, count written well ahead
    prog.add_ref(cas_enc::loopr(1, 0, 14, 0), "loop_register", FIX_END);
    prog.stop();
    prog.one(cas_enc::vldq(3, 1));
    prog.one(cas_enc::m_imm("VST", 3, 4, 1));
    prog.one(cas_enc::vstq(3, 0));
    prog.label("loop_register");
    loop_readback(prog);
    for (int trip = 0; trip < 9; trip++) begin
      shadow_gather(3, 1);
      shadow_store(3, result);
      result += 32'd16;
      shadow_scatter(3, 0);
    end

    // Element LOOPI of 13: 8 lanes, then 5
    prog.add_ref(cas_enc::loopi(0, 1, 13, 0), "loop_tail", FIX_END);
    prog.stop();
    prog.one(cas_enc::vldq(5, 0));
    prog.one(cas_enc::m_imm("VST", 5, 4, 1));
    prog.one(cas_enc::vstq(5, 1));
    prog.label("loop_tail");
    loop_readback(prog);
    for (int trip = 0; trip < 2; trip++) begin
      logic [7:0] mask = (trip == 0) ? 8'hFF : 8'h1F;
      shadow_gather(5, 0, mask);
      shadow_store(5, result, mask);
      result += 32'd16;
      shadow_scatter(5, 1, mask);
    end

    // Element LOOPR of 5 right after its count, a scatter ending the body
    prog.one(cas_enc::u("MOVI", 15, 5));
    prog.add_ref(cas_enc::loopr(0, 1, 15, 0), "loop_short", FIX_END);
    prog.stop();
    prog.one(cas_enc::vldq(6, 1));
    prog.one(cas_enc::m_imm("VST", 6, 4, 1));
    prog.one(cas_enc::vstq(6, 0));
    prog.label("loop_short");
    loop_readback(prog);
    shadow_gather(6, 1, 8'h1F);
    shadow_store(6, result, 8'h1F);
    result += 32'd16;
    shadow_scatter(6, 0, 8'h1F);

    // LOOPI of 3 around an element LOOPR of 11, one end
    prog.add_ref(cas_enc::loopi(0, 0, 3, 0), "loop_nest", FIX_END);
    prog.stop();
    prog.add_ref(cas_enc::loopr(1, 1, 16, 0), "loop_nest", FIX_END);
    prog.stop();
    prog.one(cas_enc::vldq(7, 0));
    prog.one(cas_enc::m_imm("VST", 7, 4, 1));
    prog.one(cas_enc::vstq(7, 1));
    prog.label("loop_nest");
    loop_readback(prog);
    for (int outer = 0; outer < 3; outer++) begin
      for (int trip = 0; trip < 2; trip++) begin
        logic [7:0] mask = (trip == 0) ? 8'hFF : 8'h07;
        shadow_gather(7, 0, mask);
        shadow_store(7, result, mask);
        result += 32'd16;
        shadow_scatter(7, 1, mask);
      end
    end
    prog.one(cas_enc::qgetp(10, 0));
    prog.one(cas_enc::qgetp(11, 1));
    shadow_qgetp(10, 0);
    shadow_qgetp(11, 1);
    shadow_qgetp(12, 0);
    shadow_qgeth(13, 1);
    shadow_qgeth(14, 0);
    shadow_qgetp(15, 1);
    readback(prog, 0);
    readback(prog, 1);
    shadow_r[4] = result;
    shadow_r[13] = 32'd12;
    run_corner(prog, "qpp_loop");
    env.expect_equal("qpp_loop: traps", env.sb.traps, 0);
  endtask

  // --------------------------------------------------------------------------
  // Interrupt and debug halt between a QSETB and its first access
  // --------------------------------------------------------------------------
  // The handler logs EPC and CAUSE at r23, masks every source, clears the
  // latched ones, and then sets up Q1 again and gathers and scatters through
  // it. It saves and restores nothing and uses r22, r25, r28, v26 and v27.
  localparam int QPP_LINE = 3;

  function cas_prog qpp_irq_frame(state_t handler_state);
    cas_prog prog = new();
    logic [31:0] words[4] = '{default: 32'd0};
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();
    prog.label("handler");
    prog.li(28, env.TRAP + 32'(cas_pkg::TRAP_EPC));
    prog.one(cas_enc::m_imm("LW", 25, 28, 0));
    prog.li(28, env.TRAP + 32'(cas_pkg::TRAP_CAUSE));
    prog.one(cas_enc::m_imm("LW", 22, 28, 0));
    prog.one(cas_enc::m_imm("SW", 25, R_LOG, 1));
    prog.one(cas_enc::m_imm("SW", 22, R_LOG, 1));
    prog.li(28, IRQ + 32'(cas_pkg::IRQ_ENABLE));
    prog.one(cas_enc::u("MOVI", 25, 0));
    prog.one(cas_enc::m_imm("SW", 25, 28, 0));
    prog.li(28, IRQ + 32'(cas_pkg::IRQ_PENDING));
    prog.li(25, 32'h01FF_0000);
    prog.one(cas_enc::m_imm("SW", 25, 28, 0));
    prog.li(25, handler_state.base);
    prog.li(22, {3'd0, 13'(handler_state.e), 3'd0, 13'(handler_state.k)});
    prog.one(cas_enc::qsetb(1, 25, 22));
    prog.one(cas_enc::vldq(26, 1));
    prog.one(cas_enc::vstq(26, 1));
    prog.one(cas_enc::qgetp(27, 1));
    prog.one(cas_enc::rett());
    prog.label("start");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(R_SCRATCH, prog.addr_of("handler"));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_STATUS));
    prog.one(cas_enc::u("MOVI", R_SCRATCH, 1));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.li(R_LOG, QPP_LOG);
    words[QPP_LINE/8][4*(QPP_LINE%8)+:4] = 4'd2;
    words[DOORBELL/8][4*(DOORBELL%8)+:4] = 4'd2;
    cas_gen::irq_config(prog, '0, words);
    table_words.delete();
    table_entries = 0;
    log_entries   = 0;
    return prog;
  endfunction

  // Line 3 stays high. Each round restores P and H of Q0, enables the line
  // 0 to 6 bundles before a QSETB with a new BASE and gathers right after
  // it, so some entries replace that gather. A last round places a WFI in
  // the QSETB bundle and the host rings the doorbell, so the entry must
  // replace the gather (ISA section 9.6).
  task automatic qpp_irq_setup();
    state_t first = ascending(QPP_WINDOW, 0);
    state_t second = stride(QPP_OTHER, 0, 512);
    cas_prog prog = qpp_irq_frame(second);
    logic [31:0] targets[$];
    logic [31:0] wake_target;
    int hits = 0;
    bit seen;
    bit left_halt;
    bit reached;
    shadow_clear();
    load_block(QPP_WINDOW, QPP_K + 16, 16'h1700);
    load_block(QPP_OTHER, 512, 16'h2700);
    shadow_block(QPP_WINDOW, QPP_K + 16, 16'h1700);
    setup(prog, 1, second);
    setup(prog, 0, first);
    shadow[1] = second;
    for (int round = 0; round < 8; round++) begin
      logic [31:0] base = QPP_WINDOW + 32'(8 * round);
      logic [24:0] lines = '0;
      lines[(round < 7) ? QPP_LINE : DOORBELL] = 1'b1;
      prog.li(R_BASE, base);
      prog.one(cas_enc::qsetp(0, V_INDEX));
      prog.one(cas_enc::qseth(0, V_STEP));
      write_enable(prog, lines);
      if (round < 7) begin
        for (int index = 0; index < round; index++) prog.one(cas_enc::i("ADDI", 13, 13, 1));
        prog.one(cas_enc::qsetb(0, R_BASE, R_DESC));
        targets.push_back(prog.here());
      end else begin
        prog.add(cas_enc::qsetb(0, R_BASE, R_DESC));
        prog.add(cas_enc::wfi());
        prog.stop();
        wake_target = prog.here();
      end
      prog.one(cas_enc::vldq(1 + round, 0));
      prog.one(cas_enc::qgetp(10 + round, 0));
      for (int index = 0; index < 16; index++) prog.one(cas_enc::i("ADDI", 14, 14, 1));
      shadow[0]      = first;
      shadow[0].base = base;
      shadow_gather(1 + round, 0);
      shadow_qgetp(10 + round, 0);
    end
    readback(prog, 0);
    readback(prog, 1);
    finish(prog);
    env.irq_used = 1;
    load_tables();
    env.load_program(prog);
    env.begin_run(prog);
    env.set_line(QPP_LINE, 1);

    // The WFI round
    wait_waiting("qpp_irq_setup", STEP_CYCLES, seen);
    cycles(40);
    host_doorbell();
    wait_entry("qpp_irq_setup", DOORBELL, 1, 500, seen);
    if (seen) begin
      env.expect_equal("qpp_irq_setup: EPC of the WFI wake", env.sb.irq_log[$].pc, wake_target);
      env.expect_equal("qpp_irq_setup: entry from the WFI", env.sb.irq_log[$].wfi_wake, 1'b1);
    end

    env.wait_stop(200000, left_halt);
    env.end_run(prog, 200000, left_halt, reached);
    if (reached) begin
      env.compare_state(32'h0, env.model.dtcm_size);
      compare_engines("qpp_irq_setup");
      for (int index = 0; index < 2 * env.sb.irq_log.size(); index++)
        shadow[1] = advance(shadow[1]);
      compare_shadow("qpp_irq_setup");
      compare_expected("qpp_irq_setup");
    end
    env.set_line(QPP_LINE, 0);
    foreach (env.sb.irq_log[index]) begin
      foreach (targets[round]) if (env.sb.irq_log[index].pc == targets[round]) hits++;
    end
    $display("qpp_irq_setup: %0d entries, %0d replaced the gather after a QSETB, WFI wake at %08h",
             env.sb.irq_log.size(), hits, wake_target);
    env.expect_equal("qpp_irq_setup: entries, one a round", env.sb.irq_log.size(), 8);
    env.expect_equal("qpp_irq_setup: line entries", entries_of(QPP_LINE), 7);
    env.checks++;
    if (hits == 0) env.error("qpp_irq_setup: no line entry replaced the gather after its QSETB");
    env.expect_equal("qpp_irq_setup: faults", env.sb.traps, 0);
  endtask

  // A breakpoint on the gather after a QSETB of Q0, then a step over it. A
  // WFI beside a QSETB of Q1 is halted by a debug request, Q1's BASE is
  // written through the debug port, and the gather after the resume must
  // use that BASE.
  task automatic qpp_halt_setup();
    cas_prog prog = qpp_frame();
    state_t first = ascending(QPP_WINDOW, 0);
    state_t second = stride(QPP_OTHER, 0, 1024);
    logic [31:0] q0_descriptor = {3'b101, 13'd672, 3'b010, 13'd1024};
    logic [31:0] q1_descriptor = {3'b000, 13'd0, 3'b111, 13'd1008};
    logic [31:0] break_at;
    logic [31:0] wake_at;
    logic [31:0] value;
    int commits;
    bit seen;
    bit left_halt;
    bit reached;
    shadow_clear();
    load_block(QPP_WINDOW, QPP_K, 16'h1900);
    load_block(QPP_OTHER, 1024, 16'h2900);
    shadow_block(QPP_WINDOW, QPP_K, 16'h1900);
    shadow_block(QPP_OTHER, 1024, 16'h2900);
    setup(prog, 0, first);
    setup(prog, 1, second);
    shadow[0] = first;
    shadow[1] = second;
    prog.one(cas_enc::vldq(1, 0));
    shadow_gather(1, 0);
    prog.li(4, QPP_OTHER + 32'd16);
    prog.li(5, q0_descriptor);
    prog.li(6, QPP_WINDOW + 32'd8);
    prog.li(7, q1_descriptor);
    prog.one(cas_enc::qsetb(0, 4, 5));
    shadow_base(0, QPP_OTHER + 32'd16, q0_descriptor);
    break_at = prog.here();
    prog.one(cas_enc::vldq(2, 0));
    prog.one(cas_enc::qgetp(3, 0));
    prog.add(cas_enc::qsetb(1, 6, 7));
    prog.add(cas_enc::wfi());
    prog.stop();
    wake_at = prog.here();
    prog.one(cas_enc::vldq(4, 1));
    prog.add(cas_enc::qgetb(8, 1));
    prog.add(cas_enc::qgetp(5, 0));
    prog.stop();
    readback(prog, 0);
    readback(prog, 1);
    finish(prog);
    load_tables();
    env.load_program(prog);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_ADDR) + 32'h8, break_at);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'd1);
    env.begin_run(prog);

    // Breakpoint on the gather
    env.wait_stop(20000, left_halt);
    cycles(8);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal("qpp_halt_setup: DBG_STATUS at the breakpoint", value, 32'h7);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
    env.expect_equal("qpp_halt_setup: DBG_PC at the breakpoint", value, break_at);
    env.expect_equal("qpp_halt_setup: model at the breakpoint", env.model.pc, break_at);
    compare_engines("qpp_halt_setup: at the breakpoint");
    compare_shadow("qpp_halt_setup: at the breakpoint");
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'd0);

    // One step over it
    commits = env.sb.commits;
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd4);
    cycles(60);
    env.expect_equal("qpp_halt_setup: bundles in the step", env.sb.commits - commits, 1);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal("qpp_halt_setup: DBG_STATUS after the step", value, 32'h5);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
    env.expect_equal("qpp_halt_setup: DBG_PC after the step", value, break_at + 32'd4);
    shadow_gather(2, 0);
    compare_engines("qpp_halt_setup: after the step");
    compare_shadow("qpp_halt_setup: after the step");

    // Halt in the WFI beside the QSETB of Q1
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    wait_waiting("qpp_halt_setup", STEP_CYCLES, seen);
    cycles(40);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd1);
    cycles(50);
    env.expect_equal("qpp_halt_setup: halted in the WFI", env.ctl.halted, 1'b1);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal("qpp_halt_setup: DBG_STATUS in the WFI", value, 32'h3);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
    env.expect_equal("qpp_halt_setup: DBG_PC in the WFI", value, wake_at);
    env.model.waiting = 0;
    shadow_qgetp(3, 0);
    shadow_base(1, QPP_WINDOW + 32'd8, q1_descriptor);
    compare_engines("qpp_halt_setup: in the WFI");
    compare_shadow("qpp_halt_setup: in the WFI");
    qpp_write(16, QPP_WINDOW + 32'd24);
    shadow[1].base = QPP_WINDOW + 32'd24;
    compare_engines("qpp_halt_setup: after the BASE write");
    compare_shadow("qpp_halt_setup: after the BASE write");

    // On to the end
    shadow_gather(4, 1);
    shadow_qgetp(5, 0);
    shadow_r[8] = QPP_WINDOW + 32'd24;
    shadow_r[9] = {3'd0, q1_descriptor[28:16], 3'd0, q1_descriptor[12:0]};
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    env.wait_stop(100000, left_halt);
    env.end_run(prog, 100000, left_halt, reached);
    if (reached) begin
      env.compare_state(32'h0, env.model.dtcm_size);
      compare_engines("qpp_halt_setup: at the end");
      compare_shadow("qpp_halt_setup: at the end");
      compare_expected("qpp_halt_setup");
    end
    env.expect_equal("qpp_halt_setup: traps", env.sb.traps, 0);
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
      "vextr_v0_mask": vextr_v0_mask();
      "qpp_skip": qpp_skip();
      "qpp_loop": qpp_loop();
      "qpp_irq_setup": qpp_irq_setup();
      "qpp_halt_setup": qpp_halt_setup();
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

// ============================================================================
// cas_tb_tests_loop.svh : Loop overhead sweep and loop-buffer tags
// ============================================================================
class cas_loop_tests extends cas_irq_tests;
  localparam int R_POINTER = 1;
  localparam int R_PASS = 9;
  localparam int R_COUNT_ADDR = 5;
  localparam int R_COUNT_REG = 7;
  localparam int R_FLAG = 20;
  localparam int R_ONE = 23;
  localparam int PASSES = 2;
  localparam int OUTER_TRIPS = 2;
  localparam int LARGE_COUNT = 300;
  localparam int LARGE_ELEMENTS = 1016;
  localparam int LARGE_TAIL_ELEMENTS = 1023;
  localparam logic [31:0] STORE_AREA = 32'h0000_2000;
  localparam logic [31:0] COUNT_TABLE = 32'h0000_6000;
  localparam logic [31:0] HOST_WEIGHT = cas_pkg::CTRL_BASE + 32'(cas_pkg::SYS_ARB_WEIGHT) + 32'h0C;

  typedef enum int {
    SHAPE_SINGLE,
    SHAPE_NEST_SAME,
    SHAPE_NEST_DIFF,
    SHAPE_REGISTER
  } shape_e;

  typedef enum int {
    MODE_PLAIN,
    MODE_ELEMENT,
    MODE_TAIL
  } mode_e;

  typedef struct {
    logic [31:0]     pc;
    longint          cycle;
    bit              trap;
    cas_pkg::cause_e cause;
  } stamp_t;

  typedef struct {
    shape_e      shape;
    mode_e       mode;
    int          count;
    int          trips;
    int          body;
    int          distance;
    bit          from_load;
    logic [31:0] setup_pc;
    logic [31:0] after_pc;
    int          bundles;
    longint      seen[PASSES];
  } sweep_case_t;

  typedef struct {
    int    index;
    int    rd;
    string label;
  } address_fix_t;

  stamp_t       stamps     [$];
  address_fix_t address_fix[$];
  logic  [31:0] spin_pc;
  bit           spin_seen;
  bit           watching;
  int           sweep_failures;
  string        failed_cases[$];
  bit           strict;

  function new(cas_env env, int seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Commit stamps
  // --------------------------------------------------------------------------
  // Runs a step behind the monitor at each falling edge, so every bundle that
  // the scoreboard has just replayed is stamped with the cycle of its commit.
  task automatic watch_commits();
    cas_commit previous;
    if (watching) return;
    watching = 1;
    forever begin
      @(negedge env.ctl.clk);
      #1;
      if (env.sb.last != null && env.sb.last != previous) begin
        stamp_t stamp;
        previous    = env.sb.last;
        stamp.pc    = previous.pc;
        stamp.cycle = env.ctl.cycle;
        stamp.trap  = previous.trap;
        stamp.cause = previous.cause;
        stamps.push_back(stamp);
        if (previous.pc == spin_pc) spin_seen = 1;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Program helpers
  // --------------------------------------------------------------------------
  // Loads a code address in two bundles whose values are filled in once the
  // label is placed
  function void li_label(cas_prog prog, int rd, string label);
    address_fix_t fix;
    fix.rd    = rd;
    fix.label = label;
    fix.index = li_hole(prog, rd);
    address_fix.push_back(fix);
  endfunction

  function void resolve_addresses(cas_prog prog);
    foreach (address_fix[index])
      li_patch(prog, address_fix[index].index, address_fix[index].rd,
               prog.addr_of(address_fix[index].label));
    address_fix.delete();
  endfunction

  // Two bundles that load rd with a value known only once later words are
  // written, and the patch that fills them in. Returns the first word's index.
  function int li_hole(cas_prog prog, int rd);
    int index = prog.words.size();
    prog.one(cas_enc::u("MOVI", rd, 0));
    prog.one(cas_enc::u("MOVHI", rd, 0));
    return index;
  endfunction

  function void li_patch(cas_prog prog, int index, int rd, logic [31:0] value);
    prog.words[index]       = cas_enc::u("MOVI", rd, int'({{15{value[16]}}, value[16:0]}));
    prog.words[index+1]     = cas_enc::u("MOVHI", rd, int'({1'b0, value[31:16]}));
    prog.words[index][31]   = 1'b1;
    prog.words[index+1][31] = 1'b1;
  endfunction

  function logic [31:0] body_add(int bundle, int step = 1);
    return cas_enc::i("ADDI", 10 + bundle % 8, 10 + bundle % 8, step);
  endfunction

  // Independent scalar adds and vector ops on constant sources
  function void emit_body(cas_prog prog, int length, bit store);
    for (int bundle = 0; bundle < length; bundle++) begin
      prog.add(body_add(bundle, 1 + bundle % 5));
      if (store && bundle == 0) prog.add(cas_enc::m_imm("VST", 1, R_POINTER, 1));
      if (bundle % 3 == 1) prog.add(cas_enc::v0("VADD", 20 + bundle % 4, 1, 2));
      if (bundle % 3 == 2) prog.add(cas_enc::v1("VSUB", 24 + bundle % 4, 3, 1));
      prog.stop();
    end
  endfunction

  // Clears both loops so that no stale END meets the next program
  function void clear_loops(cas_prog prog);
    for (int loop = 0; loop < 2; loop++) begin
      string skip = $sformatf("clear_%0d", loop);
      prog.add_ref(cas_enc::loopi(loop, 0, 0, 0), skip, FIX_END);
      prog.stop();
      prog.one(cas_enc::nop());
      prog.label(skip);
    end
  endfunction

  function void vector_constants(cas_prog prog);
    prog.li(R_POINTER, 32'h0000_1000);
    for (int index = 1; index <= 3; index++) begin
      prog.one(cas_enc::m_imm("VLD", index, R_POINTER, 1));
    end
    prog.one(cas_enc::u("MOVI", 24, 0));
  endfunction

  // --------------------------------------------------------------------------
  // Sweep cases
  // --------------------------------------------------------------------------
  function int count_of(mode_e mode, int trips, bit largest);
    case (mode)
      MODE_PLAIN:   return largest ? LARGE_COUNT : trips;
      MODE_ELEMENT: return largest ? LARGE_ELEMENTS : 8 * trips;
      default:      return largest ? LARGE_TAIL_ELEMENTS : (trips == 0 ? 0 : 8 * trips - 3);
    endcase
  endfunction

  // Bundles committed after the setup bundle up to and including the first
  // bundle after the loop, counted from the shape. An inner count of zero in
  // a shared-end nest skips to the shared END, which leaves the outer body
  // without a loop-back.
  function int shape_bundles(shape_e shape, int trips, int body);
    int inner = trips * body;
    case (shape)
      SHAPE_SINGLE, SHAPE_REGISTER: return inner + 1;
      SHAPE_NEST_SAME: return (trips == 0 ? 1 : OUTER_TRIPS * (1 + inner)) + 1;
      default:         return OUTER_TRIPS * (3 + inner) + 1;
    endcase
  endfunction

  // Cycles a register-count loop may add, from the distance rule of the ISA
  // (sections 7.1 and 10.1). The bundle after the setup is bundle 1.
  function void register_cost(sweep_case_t item, output int low, output int high);
    int needed = item.from_load ? 5 : 3;
    bit masked = (item.mode != MODE_PLAIN) && (item.count % 8 != 0);
    low  = 0;
    high = 0;
    if (item.distance >= needed) return;
    if (item.count == 0) begin
      low  = 4;
      high = 4;
    end else if (masked && (item.trips - 1) * item.body + 1 <= 2) begin
      low  = 5;
      high = 5;
    end else if (item.trips * item.body <= 2) begin
      low  = 4;
      high = 4;
    end else if (item.trips <= 3) begin
      high = 2;
    end
  endfunction

  // The two first-run costs that ISA section 10.1 lists against the zero
  // overhead target. The strict sweep holds them to zero as well.
  function bit listed_exception(sweep_case_t item);
    int needed = item.from_load ? 5 : 3;
    if (item.count != 0) return 0;
    if (item.shape == SHAPE_NEST_SAME) return 1;
    return item.shape == SHAPE_REGISTER && item.distance >= needed;
  endfunction

  function string shape_name(sweep_case_t item);
    case (item.shape)
      SHAPE_SINGLE:    return "single";
      SHAPE_NEST_SAME: return "nest_same";
      SHAPE_NEST_DIFF: return "nest_diff";
      default: begin
        if (item.from_load) return $sformatf("LW+%0d", item.distance);
        return $sformatf("MOVI+%0d", item.distance);
      end
    endcase
  endfunction

  function string mode_name(mode_e mode);
    case (mode)
      MODE_PLAIN:   return "plain";
      MODE_ELEMENT: return "element";
      default:      return "tail";
    endcase
  endfunction

  // The count register of a LOOPR is written by a MOVI or by a load, with a
  // number of independent bundles before the setup
  function void emit_count(cas_prog prog, sweep_case_t item);
    if (item.from_load) begin
      prog.one(cas_enc::u("MOVI", R_COUNT_ADDR, int'(COUNT_TABLE) + 4 * item.count));
      prog.one(cas_enc::m_imm("LW", R_COUNT_REG, R_COUNT_ADDR, 0));
    end else begin
      prog.one(cas_enc::u("MOVI", R_COUNT_REG, item.count));
    end
    repeat (item.distance) prog.one(cas_enc::i("ADDI", 19, 19, 1));
  endfunction

  function void emit_case(cas_prog prog, ref sweep_case_t item, input int number);
    string tag = $sformatf("sweep_%0d", number);
    bit element = (item.mode != MODE_PLAIN);
    prog.li(R_POINTER, STORE_AREA);
    prog.one(cas_enc::u("MOVI", R_PASS, PASSES));
    prog.label({tag, "_pass"});
    if (item.shape == SHAPE_REGISTER) emit_count(prog, item);
    item.setup_pc = prog.here();
    case (item.shape)
      SHAPE_SINGLE: begin
        prog.add_ref(cas_enc::loopi(number % 2, element, item.count, 0), {tag, "_end"}, FIX_END);
        if (number % 4 >= 2) prog.add(cas_enc::v0("VADD", 28, 1, 3));
        prog.stop();
        emit_body(prog, item.body, element);
      end
      SHAPE_REGISTER: begin
        prog.add_ref(cas_enc::loopr(number % 2, element, R_COUNT_REG, 0), {tag, "_end"}, FIX_END);
        prog.stop();
        emit_body(prog, item.body, element);
      end
      SHAPE_NEST_SAME: begin
        prog.add_ref(cas_enc::loopi(0, 0, OUTER_TRIPS, 0), {tag, "_end"}, FIX_END);
        prog.stop();
        prog.add_ref(cas_enc::loopi(1, element, item.count, 0), {tag, "_end"}, FIX_END);
        if (number % 4 >= 2) prog.add(cas_enc::v0("VADD", 28, 1, 3));
        prog.stop();
        emit_body(prog, item.body, element);
      end
      default: begin
        prog.add_ref(cas_enc::loopi(0, 0, OUTER_TRIPS, 0), {tag, "_end"}, FIX_END);
        prog.stop();
        prog.one(cas_enc::i("ADDI", 18, 18, 1));
        prog.add_ref(cas_enc::loopi(1, element, item.count, 0), {tag, "_inner"}, FIX_END);
        prog.stop();
        emit_body(prog, item.body, element);
        prog.label({tag, "_inner"});
        prog.one(cas_enc::i("ADDI", 19, 19, 1));
      end
    endcase
    prog.label({tag, "_end"});
    item.after_pc = prog.here();
    prog.one(cas_enc::i("ADDI", R_PASS, R_PASS, -1));
    prog.add_ref(cas_enc::b("BNE.T", R_PASS, 24, 0), {tag, "_pass"}, FIX_B);
    prog.stop();
  endfunction

  // One program holds every trip count and body length of a LOOPI shape and
  // mode, or every mode of one register-count source and distance. Register
  // counts are swept over the short loops whose exit can come before the
  // count reaches fetch.
  task automatic sweep_program(shape_e shape, mode_e modes[$], int distance = 0,
                               bit from_load = 0);
    int trip_grid[$] = '{0, 1, 2, 3, 4, 8, 9, -1};
    int body_grid[$] = '{1, 2, 3, 4, 7, 8, 9, 31, 63, 64};
    sweep_case_t cases[$];
    cas_prog prog = new();
    longint budget = 0;
    bit stores = 0;
    bit reached;
    string title;
    if (shape == SHAPE_REGISTER) begin
      trip_grid = '{0, 1, 2, 3, 4, 5, 8, 9};
      body_grid = '{1, 2, 3, 4, 5, 7, 8, 31};
    end
    vector_constants(prog);
    foreach (modes[mode_index]) begin
      foreach (trip_grid[trip_index]) begin
        foreach (body_grid[body_index]) begin
          sweep_case_t item;
          bit largest = (trip_grid[trip_index] < 0);
          item.shape     = shape;
          item.mode      = modes[mode_index];
          item.distance  = distance;
          item.from_load = from_load;
          item.count     = count_of(item.mode, trip_grid[trip_index], largest);
          item.trips     = (item.mode == MODE_PLAIN) ? item.count : (item.count + 7) / 8;
          item.body      = body_grid[body_index];
          item.bundles   = shape_bundles(shape, item.trips, item.body);
          emit_case(prog, item, cases.size());
          cases.push_back(item);
          budget += 3 * PASSES * item.bundles + 40;
        end
      end
      if (modes[mode_index] != MODE_PLAIN) stores = 1;
    end
    clear_loops(prog);
    finish(prog);
    title = $sformatf("sweep %s %s", shape_name(cases[0]), mode_name(modes[0]));
    if (prog.words.size() * 4 > int'(cas_pkg::ITCM_SIZE)) begin
      env.error($sformatf("%s: program of %0d words does not fit the ITCM", title,
                          prog.words.size()));
      return;
    end

    stamps.delete();
    env.load_program(prog);
    env.run(prog, int'(budget) + 20000, reached);
    if (!reached) begin
      env.error($sformatf("%s: the program did not reach its end, no cycles judged", title));
      return;
    end
    env.compare_state(32'h0, 32'(4 * env.DATA_WORDS), stores);
    judge_cases(cases);
  endtask

  // Cycles between the setup commit and the commit of the first bundle after
  // the loop, against the bundles the shape commits in that span
  function void judge_cases(ref sweep_case_t cases[$]);
    int where[logic [31:0]][$];
    foreach (cases[index]) begin
      where[cases[index].setup_pc] = {};
      where[cases[index].after_pc] = {};
    end
    foreach (stamps[index]) begin
      if (where.exists(stamps[index].pc)) where[stamps[index].pc].push_back(index);
    end
    foreach (cases[index]) begin
      sweep_case_t item = cases[index];
      string shape = $sformatf("%-9s %-7s count %4d trips %4d body %2d", shape_name(item),
                               mode_name(item.mode), item.count, item.trips, item.body);
      int low = 0;
      int high = 0;
      bit failed = 0;
      if (item.shape == SHAPE_REGISTER) register_cost(item, low, high);
      env.checks++;
      if (where[item.setup_pc].size() != PASSES || where[item.after_pc].size() != PASSES) begin
        env.error($sformatf("%s: setup committed %0d times and the exit %0d times, expected %0d",
                            shape, where[item.setup_pc].size(), where[item.after_pc].size(),
                            PASSES));
        failed_cases.push_back(shape);
        continue;
      end
      for (int pass = 0; pass < PASSES; pass++) begin
        int first = where[item.setup_pc][pass];
        int last = where[item.after_pc][pass];
        longint overhead;
        env.checks++;
        if (last - first != item.bundles) begin
          env.error($sformatf("%s pass %0d: the model committed %0d bundles, the shape %0d",
                              shape, pass + 1, last - first, item.bundles));
          failed = 1;
        end
        item.seen[pass] = stamps[last].cycle - stamps[first].cycle;
        overhead = item.seen[pass] - longint'(item.bundles);
        if (overhead < low || overhead > high + int'(!strict && pass == 0 &&
                                                      listed_exception(item)))
          failed = 1;
      end
      if (failed)
        $display("loop_sweep: %s expected %6d+%0d..%0d seen %6d %6d  OVERHEAD", shape,
                 item.bundles, low, high, item.seen[0], item.seen[1]);
      else
        $display("loop_sweep: %s expected %6d+%0d..%0d seen %6d %6d", shape, item.bundles, low,
                 high, item.seen[0], item.seen[1]);
      if (failed) begin
        sweep_failures++;
        failed_cases.push_back($sformatf("%s expected %0d plus %0d to %0d, seen %0d and %0d",
                                         shape, item.bundles, low, high, item.seen[0],
                                         item.seen[1]));
      end
    end
  endfunction

  task automatic loop_sweep();
    mode_e all_modes[$] = '{MODE_PLAIN, MODE_ELEMENT, MODE_TAIL};
    int distances[4] = '{0, 2, 3, 6};
    int load_distances[2] = '{4, 5};
    logic [31:0] counts[$];
    fork
      watch_commits();
    join_none
    env.load_random_data(gen);
    for (int count = 0; count < 128; count++) counts.push_back(32'(count));
    env.load_data(COUNT_TABLE, counts);
    $display("loop_sweep: cycles from the setup commit to the exit commit, first and second pass");
    for (int shape = 0; shape < 3; shape++) begin
      foreach (all_modes[mode]) sweep_program(shape_e'(shape), '{all_modes[mode]});
    end
    foreach (distances[index]) sweep_program(SHAPE_REGISTER, all_modes, distances[index], 0);
    foreach (load_distances[index])
    sweep_program(SHAPE_REGISTER, all_modes, load_distances[index], 1);
    foreach (failed_cases[index]) env.error($sformatf("loop overhead: %s", failed_cases[index]));
    $display("loop_sweep: %0d cases outside their allowed overhead", sweep_failures);
  endtask

  // --------------------------------------------------------------------------
  // Loop-buffer tags
  // --------------------------------------------------------------------------
  // Routine at a granule boundary: its setup bundle closes the first granule,
  // the body fills the second and the exit sits in the third, so each can
  // carry its own execute rights. The exit goes back through the handler with
  // a TRAP, or straight to r26.
  function void emit_routine(cas_prog prog, string name, logic [31:0] base, bit trap_exit = 1);
    while (prog.here() < base + 32'd60) prog.one(cas_enc::nop());
    prog.label(name);
    prog.add_ref(cas_enc::loopi(0, 0, 5, 0), {name, "_end"}, FIX_END);
    prog.stop();
    prog.label({name, "_start"});
    for (int bundle = 0; bundle < 8; bundle++) begin
      prog.add(body_add(bundle, 1 + bundle));
      prog.add(cas_enc::v0("VADD", 20 + bundle % 4, 1, 2));
      prog.stop();
    end
    prog.label({name, "_end"});
    prog.one(cas_enc::i("ADDI", 16, 16, 1));
    if (trap_exit) prog.one(cas_enc::trap(0));
    else prog.one(cas_enc::r("JR", 0, R_RETURN, 0));
  endfunction

  // Drops to user mode in a domain at a routine, and comes back to the label
  // through the handler
  function void call_user(cas_prog prog, int domain, string routine, string back);
    li_label(prog, R_RETURN, back);
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_STATUS));
    prog.li(21, {21'd0, 3'(domain), 8'h02});
    prog.one(cas_enc::m_imm("SW", 21, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP);
    li_label(prog, 21, routine);
    prog.one(cas_enc::m_imm("SW", 21, R_ADDR, 0));
    prog.one(cas_enc::rett());
    prog.label(back);
  endfunction

  function void call_supervisor(cas_prog prog, string routine, string back);
    li_label(prog, R_RETURN, back);
    prog.add_ref(cas_enc::j("J", 0), routine, FIX_J);
    prog.stop();
    prog.label(back);
  endfunction

  function void read_trap(cas_prog prog, int cause_reg, int tval_reg);
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_CAUSE));
    prog.one(cas_enc::m_imm("LW", cause_reg, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVAL));
    prog.one(cas_enc::m_imm("LW", tval_reg, R_ADDR, 0));
  endfunction

  // The bundle after each commit of a routine's setup bundle: a commit of the
  // first body bundle, or the FETCH_FAULT there where the run is denied
  function void check_entries(string what, logic [31:0] setup, logic [31:0] start,
                              bit denied[$]);
    int entry = 0;
    foreach (stamps[index]) begin
      if (stamps[index].pc != setup || stamps[index].trap) continue;
      env.checks++;
      if (entry >= denied.size()) begin
        env.error($sformatf("%s: setup bundle committed more than %0d times", what,
                            denied.size()));
        return;
      end
      if (index + 1 >= stamps.size()) begin
        env.error($sformatf("%s run %0d: nothing committed after the setup", what, entry + 1));
      end else if (stamps[index+1].pc != start) begin
        env.error($sformatf("%s run %0d: bundle %08h follows the setup, not the loop start %08h",
                            what, entry + 1, stamps[index+1].pc, start));
      end else if (denied[entry] && !(stamps[index+1].trap &&
                                      stamps[index+1].cause == cas_pkg::CAUSE_FETCH_FAULT)) begin
        env.error($sformatf("%s run %0d: loop start executed without execute permission", what,
                            entry + 1));
      end else if (!denied[entry] && stamps[index+1].trap) begin
        env.error($sformatf("%s run %0d: loop start trapped with cause %0d", what, entry + 1,
                            stamps[index+1].cause));
      end
      entry++;
    end
    env.checks++;
    if (entry != denied.size())
      env.error($sformatf("%s: %0d runs seen, %0d planned", what, entry, denied.size()));
  endfunction

  task automatic lbuf_tags();
    cas_prog prog = frame();
    logic [31:0] first = cas_pkg::ITCM_BASE + 32'h2000;
    logic [31:0] second = first + 32'h100;
    logic [31:0] third = first + 32'h200;
    logic [31:0] dtcm_last = env.model.dtcm_size - 32'd64;
    logic [31:0] patch_body;
    logic [31:0] patch_exit;
    logic [31:0] new_body;
    logic [31:0] new_exit;
    logic [31:0] third_body;
    logic [31:0] third_exit;
    logic [31:0] third_new;
    logic [31:0] third_next;
    bit reached;

    // Regions: the main code for the supervisor only, then each routine's
    // setup, body and exit granules, and the DTCM for the host's readback.
    // Domain 0 is the host's, which patches the first routine.
    vector_constants(prog);
    prog.one(cas_enc::u("MOVI", R_ONE, 1));
    mpu_region(prog, 0, cas_pkg::ITCM_BASE, first - 32'd64, 3'b100, 24'o00000000);
    mpu_region(prog, 1, first, first, 3'b100, 24'o00000443);
    mpu_region(prog, 2, first + 32'd64, first + 32'd64, 3'b100, 24'o00000043);
    mpu_region(prog, 3, first + 32'd128, first + 32'd128, 3'b100, 24'o00000443);
    mpu_region(prog, 4, second, second, 3'b100, 24'o00000040);
    mpu_region(prog, 5, second + 32'd64, second + 32'd64, 3'b000, 24'o00000040);
    mpu_region(prog, 6, second + 32'd128, second + 32'd128, 3'b100, 24'o00000040);
    mpu_region(prog, 7, 32'h0, dtcm_last, 3'b011, 24'o00000003);
    mpu_region(prog, 8, third, third + 32'd128, 3'b100, 24'o00000003);
    prog.li(R_ADDR, env.MPU);
    prog.one(cas_enc::u("MOVI", 21, 1));
    prog.one(cas_enc::m_imm("SW", 21, R_ADDR, 0));

    // First routine: supervisor, user domain 1, user domain 2 denied, domain 1
    call_supervisor(prog, "first", "back_1");
    call_user(prog, 1, "first", "back_2");
    call_user(prog, 2, "first", "back_3");
    read_trap(prog, 18, 19);
    call_user(prog, 1, "first", "back_4");

    // The third routine is left in the buffer by a plain call, with no trap,
    // RETT or synchronizing write before its next run
    call_supervisor(prog, "third", "back_t1");

    // Wait for the host to patch the first and third routines, then run
    // each with the tags of its last capture
    prog.li(R_ADDR, HOST_WEIGHT);
    prog.label("spin");
    prog.one(cas_enc::m_imm("LW", R_FLAG, R_ADDR, 0));
    prog.add_ref(cas_enc::b("BEQ.T", R_FLAG, R_ONE, 0), "spin", FIX_B);
    prog.stop();
    call_supervisor(prog, "third", "back_t2");
    call_user(prog, 1, "first", "back_5");

    // Second routine: user domain 1, then the supervisor in domain 1, denied
    call_user(prog, 1, "second", "back_6");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_DOMAIN));
    prog.one(cas_enc::m_imm("SW", R_ONE, R_ADDR, 0));
    call_supervisor(prog, "second", "back_7");
    read_trap(prog, 22, 25);
    call_user(prog, 1, "second", "back_8");

    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    if (prog.here() > first) begin
      env.error("lbuf_tags: the main code runs into the routines");
      return;
    end
    emit_routine(prog, "first", first);
    emit_routine(prog, "second", second);
    emit_routine(prog, "third", third, 0);
    resolve_addresses(prog);
    prog.finish();
    spin_pc    = prog.addr_of("spin");
    patch_body = prog.addr_of("first_start") + 32'd24;
    patch_exit = prog.addr_of("first_end");
    new_body   = body_add(3, 100);
    new_exit   = cas_enc::i("ADDI", 16, 16, 64);
    new_exit[31] = 1'b1;
    third_body = prog.addr_of("third_start") + 32'd40;
    third_exit = prog.addr_of("third_end");
    third_new  = body_add(5, 200);
    third_next = cas_enc::i("ADDI", 16, 16, 512);
    third_next[31] = 1'b1;

    fork
      watch_commits();
    join_none
    edge_data();
    env.load_program(prog);
    stamps.delete();
    spin_seen = 0;

    // Host patch while the core spins: in each routine one body bundle inside
    // the captured range and the exit bundle outside it
    fork
      begin
        while (!spin_seen) @(negedge env.ctl.clk);
        env.host.write_words(patch_body, '{new_body});
        env.model.itcm[(patch_body-cas_pkg::ITCM_BASE)>>2] = new_body;
        env.host.write_words(patch_exit, '{new_exit});
        env.model.itcm[(patch_exit-cas_pkg::ITCM_BASE)>>2] = new_exit;
        env.host.write_words(third_body, '{third_new});
        env.model.itcm[(third_body-cas_pkg::ITCM_BASE)>>2] = third_new;
        env.host.write_words(third_exit, '{third_next});
        env.model.itcm[(third_exit-cas_pkg::ITCM_BASE)>>2] = third_next;
        env.host.poke(HOST_WEIGHT, 32'd2);
      end
    join_none
    env.run(prog, 40000, reached);
    if (!reached) return;
    env.compare_state();
    env.host.poke(HOST_WEIGHT, 32'd1);

    check_entries("first routine", prog.addr_of("first"), prog.addr_of("first_start"), '{
                  0, 0, 1, 0, 0});
    check_entries("second routine", prog.addr_of("second"), prog.addr_of("second_start"), '{
                  0, 1, 0});
    check_entries("third routine", prog.addr_of("third"), prog.addr_of("third_start"), '{0, 0});
    expect_causes('{3, 8});
    env.checks++;
    if (env.sb.cause_count[3] != 2)
      env.error($sformatf("%0d fetch faults taken, 2 planned", env.sb.cause_count[3]));
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "loop_sweep": loop_sweep();
      "loop_sweep_strict": begin
        strict = 1;
        loop_sweep();
      end
      "lbuf_tags": lbuf_tags();
      default: super.run_test(name, known);
    endcase
  endtask
endclass

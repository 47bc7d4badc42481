// ============================================================================
// cas_tb_tests_mem.svh : memory path, MPU and register bus scenarios
// ============================================================================
typedef class cas_arb_record;

// One hardware-loop body of the load_after_load test: each syllable's kind,
// register and bundle, LS0 before LS1
class cas_waw_case;
  string name;
  string kinds[$];
  int    regs[$];
  int    bundle_of[$];
  int    bundles;
  bit    judged;
  int    offset;

  static function cas_waw_case make(string name, int bundles, bit judged, int offset,
                                    string kinds[$], int regs[$], int bundle_of[$]);
    cas_waw_case item = new();
    item.name      = name;
    item.bundles   = bundles;
    item.judged    = judged;
    item.offset    = offset;
    item.kinds     = kinds;
    item.regs      = regs;
    item.bundle_of = bundle_of;
    return item;
  endfunction
endclass

class cas_mem_tests extends cas_tests;
  localparam int REQUESTERS = cas_pkg::NUM_REQ;
  localparam int WAIT_TARGET = 8;
  localparam int LOAD_CYCLES = 10000;
  localparam int HOST_CHUNKS = 8;
  localparam int HOST_BEATS = 16;
  localparam logic [31:0] HOST_AREA = 32'h0000_9000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // QPP engines of the load stream, with their windows and start values
  localparam logic [31:0] QPP_START_AREA = 32'h0000_7400;
  localparam logic [31:0] QPP_WINDOW[2] = '{32'h0000_3002, 32'h0000_5004};

  typedef struct {
    logic [31:0] base;
    int          k;
    int          e;
    int          p[8];
    int          h[8];
  } engine_t;

  engine_t qpp_start[2];

  // Lane masks of p0 to p7 as random_predicates left them, and the enabled
  // lanes of the gather and scatter of each slot in the load stream
  logic [7:0] predicate_masks[8];
  int         qpp_lanes[2][2];

  // Host load and arbiter statistics
  bit     load_stop;
  bit     watch_stop;
  int     host_writes;
  int     host_reads;
  int     max_wait       [REQUESTERS];
  int     design_wait    [REQUESTERS];
  longint urgent_cycles  [REQUESTERS];
  longint watched_cycles;

  function new(cas_env env, int seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Host load on the DTCM
  // --------------------------------------------------------------------------
  // Write and read bursts of 16 beats run back to back with no backpressure.
  // A read only targets a chunk whose write response has arrived and which
  // the writer will not reach again for several bursts, so its data is known.
  task automatic host_load(logic [31:0] base, int stride, bit fixed);
    logic [31:0] expected[HOST_CHUNKS][$];
    int written = 0;
    int saved = env.host.stall_percent;
    env.host.stall_percent = 0;
    host_writes = 0;
    host_reads = 0;
    fork
      begin : writer
        while (!load_stop) begin
          int chunk = written % HOST_CHUNKS;
          logic [31:0] data[$];
          logic [3:0] strobes[$];
          logic [1:0] resp;
          for (int beat = 0; beat < HOST_BEATS; beat++) begin
            data.push_back(env.host.next());
            strobes.push_back(4'hF);
          end
          env.host.write_burst(base + 32'(stride * chunk), data, strobes, resp, 3'd2,
                               fixed ? 2'd0 : 2'd1);
          env.expect_equal($sformatf("host load write %0d response", written), resp, RESP_OKAY);
          if (fixed) expected[chunk] = '{data[HOST_BEATS-1]};
          else expected[chunk] = data;
          written++;
          host_writes++;
        end
      end
      begin : reader
        while (!load_stop) begin
          int chunk;
          logic [31:0] addr;
          logic [31:0] snapshot[$];
          logic [31:0] data[$];
          logic [1:0] resps[$];
          if (written < 2) begin
            @(negedge env.ctl.clk);
            continue;
          end
          chunk = (written - 1 - int'(env.host.next() % 2)) % HOST_CHUNKS;
          addr = base + 32'(stride * chunk);
          snapshot = expected[chunk];
          env.host.read_burst(addr, HOST_BEATS, data, resps, 3'd2, fixed ? 2'd0 : 2'd1);
          foreach (data[beat]) begin
            env.expect_equal($sformatf("host load read %08h beat %0d", addr, beat), {
                             resps[beat], data[beat]}, {
                             RESP_OKAY, fixed ? snapshot[0] : snapshot[beat]});
          end
          host_reads++;
        end
      end
    join
    env.host.stall_percent = saved;
  endtask

  // Longest wait of each requester as counted by the arbiter monitor. The
  // arbiter's own wait_cycles and urgent flags are sampled for the log only.
  task automatic watch_arbiter();
    cas_arb_record record = cas_arb_record::get();
    watched_cycles = 0;
    record.clear_longest();
    foreach (max_wait[requester]) begin
      design_wait[requester]   = 0;
      urgent_cycles[requester] = 0;
    end
    while (!watch_stop) begin
      @(negedge env.ctl.clk);
      watched_cycles++;
      foreach (design_wait[requester]) begin
        if (!$isunknown(env.ctl.arb_wait[requester]) &&
            int'(env.ctl.arb_wait[requester]) > design_wait[requester])
          design_wait[requester] = int'(env.ctl.arb_wait[requester]);
        if (env.ctl.arb_urgent[requester] === 1'b1) urgent_cycles[requester]++;
      end
    end
    max_wait = record.longest_wait;
  endtask

  // Runs a loaded program while the host loads the DTCM and the arbiter is watched
  task automatic run_under_load(cas_prog prog, logic [31:0] host_base, int stride, bit fixed,
                                int max_cycles, output bit reached);
    load_stop  = 0;
    watch_stop = 0;
    env.load_program(prog);
    env.begin_run(prog);
    fork
      begin
        bit left_halt;
        env.wait_stop(max_cycles, left_halt);
        watch_stop = 1;
        load_stop  = 1;
        env.end_run(prog, max_cycles, left_halt, reached);
      end
      host_load(host_base, stride, fixed);
      watch_arbiter();
    join
  endtask

  // Wait bound of every requester, and evidence that the load met the core.
  // LS1 is left out where every LS1 access shares a word with LS0.
  function void judge_waits(string name, int min_cycles, bit ls1_waits = 1);
    string names[REQUESTERS] = '{"LS0", "LS1", "DMA", "host"};
    cas_arb_record record = cas_arb_record::get();
    $display("%s: %0d cycles, %0d host write and %0d host read bursts", name, watched_cycles,
             host_writes, host_reads);
    foreach (max_wait[requester]) begin
      $display("%s: %-4s longest wait %0d cycles (arbiter counter %0d, urgent in %0d cycles)",
               name, names[requester], max_wait[requester], design_wait[requester],
               urgent_cycles[requester]);
      if (record.wide_grants[requester] != 0)
        $display("%s: %-4s %0d grants on more than three banks", name, names[requester],
                 record.wide_grants[requester]);
      env.checks++;
      if (max_wait[requester] > WAIT_TARGET) begin
        env.error($sformatf(
                  "%s: %s waited %0d cycles, target %0d",
                  name,
                  names[requester],
                  max_wait[requester],
                  WAIT_TARGET
                  ));
      end
    end
    env.checks++;
    if (watched_cycles < longint'(min_cycles))
      env.error($sformatf(
                "%s: only %0d cycles under load, %0d needed", name, watched_cycles, min_cycles));
    env.checks++;
    if (max_wait[cas_pkg::REQ_LS0] == 0 || (ls1_waits && max_wait[cas_pkg::REQ_LS1] == 0) ||
        max_wait[cas_pkg::REQ_HOST] == 0)
      env.error($sformatf("%s: a load-store slot or the host never waited", name));
    env.checks++;
    if (host_writes < 2 || host_reads < 2) env.error($sformatf("%s: host load too light", name));
    env.checks++;
    if (env.sb.traps != 0)
      env.error($sformatf("%s: %0d traps in a program with none", name, env.sb.traps));
  endfunction

  // Random lane masks in p1 to p7
  function void random_predicates(cas_prog prog);
    predicate_masks[0] = 8'hFF;
    for (int index = 1; index < 8; index++) begin
      predicate_masks[index] = 8'(gen.range(0, 255));
      prog.li(20, 32'(predicate_masks[index]));
      prog.one(cas_enc::pmov(index, 20));
    end
  endfunction

  // --------------------------------------------------------------------------
  // QPP engines
  // --------------------------------------------------------------------------
  static function int wrap(longint value, int k);
    longint result = value % longint'(k);
    return int'((result < 0) ? result + k : result);
  endfunction

  // Ascending interleaver sequence of ISA section 5.5.4 from index x
  static function engine_t qpp_ascending(logic [31:0] base, int x, int k, int f1, int f2);
    engine_t engine;
    engine.base = base;
    engine.k    = k;
    engine.e    = wrap(128 * longint'(f2), k);
    for (int lane = 0; lane < 8; lane++) begin
      longint index = x + lane;
      engine.p[lane] = wrap(longint'(f1) * index + longint'(f2) * index * index, k);
      engine.h[lane] = wrap(8 * f1 + 16 * longint'(f2) * index + 64 * f2, k);
    end
    return engine;
  endfunction

  static function engine_t qpp_stride(logic [31:0] base, int x, int k);
    engine_t engine;
    engine.base = base;
    engine.k    = k;
    engine.e    = 0;
    for (int lane = 0; lane < 8; lane++) begin
      engine.p[lane] = wrap(x + lane, k);
      engine.h[lane] = 8;
    end
    return engine;
  endfunction

  // Start lanes of both engines as four vectors at QPP_START_AREA
  task automatic qpp_start_data();
    logic [31:0] words[$];
    foreach (qpp_start[engine]) begin
      for (int lane = 0; lane < 8; lane += 2)
        words.push_back({16'(qpp_start[engine].p[lane+1]), 16'(qpp_start[engine].p[lane])});
      for (int lane = 0; lane < 8; lane += 2)
        words.push_back({16'(qpp_start[engine].h[lane+1]), 16'(qpp_start[engine].h[lane])});
    end
    env.load_data(QPP_START_AREA, words);
  endtask

  // Both engines set from qpp_start, through r1, r12, r13, v24 and v25
  function void qpp_setup(cas_prog prog);
    prog.li(1, QPP_START_AREA);
    foreach (qpp_start[engine]) begin
      engine_t start = qpp_start[engine];
      prog.one(cas_enc::m_imm("VLD", 24, 1, 1));
      prog.one(cas_enc::m_imm("VLD", 25, 1, 1));
      prog.li(12, start.base);
      prog.li(13, {3'd0, 13'(start.e), 3'd0, 13'(start.k)});
      prog.one(cas_enc::qsetb(engine, 12, 13));
      prog.one(cas_enc::qsetp(engine, 24));
      prog.one(cas_enc::qseth(engine, 25));
    end
  endfunction

  // A readback of one engine into v28 to v31 or r12 and r13
  function logic [31:0] qpp_readback(int engine);
    case (gen.range(0, 2))
      0:       return cas_enc::qgetp(28 + 2 * engine + gen.range(0, 1), engine);
      1:       return cas_enc::qgeth(28 + 2 * engine + gen.range(0, 1), engine);
      default: return cas_enc::qgetb(12, engine);
    endcase
  endfunction

  // A gather into v24 to v27 or a scatter of v1 to v15 on one engine, in the
  // slot given. The first load-store syllable of a bundle goes to LS0, so an
  // access in LS1 follows a readback of the other engine.
  function void qpp_access(cas_prog prog, int slot, bit scatter, int engine, int pred);
    logic [31:0] access = scatter ? cas_enc::vstq(gen.range(1, 15), engine, pred) :
        cas_enc::vldq(24 + 2 * engine + gen.range(0, 1), engine, pred);
    qpp_lanes[slot][!scatter] = $countones(predicate_masks[pred]);
    if (slot == 1) prog.add(qpp_readback(1 - engine));
    prog.add(access);
    if (slot == 0 && gen.chance(50)) prog.add(qpp_readback(1 - engine));
    prog.add(cas_enc::v0("VADD", gen.range(1, 7), gen.range(1, 23), gen.range(1, 23)));
    prog.add(cas_enc::v1("VXOR", gen.range(8, 15), gen.range(1, 23), gen.range(1, 23)));
    prog.stop();
  endfunction

  // --------------------------------------------------------------------------
  // DTCM load target
  // --------------------------------------------------------------------------
  // Both slots stream VLD and VST through four overlapping circular buffers
  // with random even steps, so accesses fall on two or three banks. With
  // qpp set, four more bundles of the loop body gather and scatter through
  // both engines, so that each slot gathers and scatters. Q0 walks the
  // interleaver of K = 1,008 and Q1 that of K = 1,024, from random start
  // indices. The scatter of LS0 enables every lane, so it takes all eight
  // banks, and the others take the masks of random predicates.
  function void load_stream(cas_prog prog, int outer, bit qpp = 0);
    int pointers[4] = '{2, 4, 6, 8};
    int slots[4] = '{0, 1, 1, 0};
    bit scatters[4] = '{0, 1, 0, 1};
    int engines[4] = '{0, 0, 1, 1};
    edge_values(prog);
    random_predicates(prog);
    if (qpp) begin
      qpp_start[0] = qpp_ascending(QPP_WINDOW[0], gen.range(0, 1007), 1008, 55, 84);
      qpp_start[1] = qpp_ascending(QPP_WINDOW[1], gen.range(0, 1023), 1024, 31, 64);
      qpp_setup(prog);
      for (int index = 3; index > 0; index--) begin
        int other = gen.range(0, index);
        int slot = slots[index];
        bit scatter = scatters[index];
        int engine = engines[index];
        slots[index]    = slots[other];
        scatters[index] = scatters[other];
        engines[index]  = engines[other];
        slots[other]    = slot;
        scatters[other] = scatter;
        engines[other]  = engine;
      end
    end
    foreach (pointers[index]) begin
      logic [31:0] buffer = 32'h2000 + 32'(32'h100 * index);
      int step = 2 * gen.range(1, 48);
      prog.li(pointers[index], buffer + 32'(2 * gen.range(0, 32'h17F)));
      prog.li(pointers[index] + 1, {16'h0300, buffer[15:0]});
      prog.li(18 + index, gen.chance(50) ? 32'(step) : -32'(step));
    end

    prog.add_ref(cas_enc::loopi(0, 0, outer, 0), "load_outer", FIX_END);
    prog.stop();
    prog.one(cas_enc::i("ADDI", 22, 22, 1));
    prog.add_ref(cas_enc::loopi(1, 0, 500, 0), "load_inner", FIX_END);
    prog.stop();
    for (int bundle = 0; bundle < 8; bundle++) begin
      int first = gen.range(0, 3);
      int second = (first + gen.range(1, 3)) % 4;
      int chosen[2] = '{first, second};
      foreach (chosen[slot]) begin
        int pointer = chosen[slot];
        if (gen.chance(50)) begin
          prog.add(cas_enc::m_circ_reg(
                   "VST", gen.range(1, 15), pointers[pointer], 18 + pointer, gen.range(0, 7)));
        end else begin
          prog.add(cas_enc::m_circ_reg(
                   "VLD",
                   16 + 4 * slot + gen.range(
                       0, 3
                   ),
                   pointers[pointer],
                   18 + pointer,
                   gen.range(
                       0, 7)
                   ));
        end
      end
      prog.add(cas_enc::v0("VADD", gen.range(1, 7), gen.range(1, 23), gen.range(1, 23)));
      prog.add(cas_enc::v1("VXOR", gen.range(8, 15), gen.range(1, 23), gen.range(1, 23)));
      prog.stop();
      if (qpp && bundle % 2 == 1) begin
        int combo = bundle / 2;
        int pred = 0;
        if (!(slots[combo] == 0 && scatters[combo])) begin
          for (int tries = 0; tries < 8 && predicate_masks[pred] inside {8'h00, 8'hFF}; tries++)
            pred = gen.range(1, 7);
        end
        qpp_access(prog, slots[combo], scatters[combo], engines[combo], pred);
      end
    end
    prog.label("load_inner");
    prog.one(cas_enc::i("ADDI", 23, 23, 1));
    prog.label("load_outer");
  endfunction

  task automatic dtcm_load();
    cas_prog prog = frame();
    bit reached;
    load_stream(prog, 3);
    finish(prog);
    edge_data();
    run_under_load(prog, HOST_AREA, 64, 0, 400000, reached);
    judge_waits("dtcm_load", LOAD_CYCLES);
    if (reached) env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // Loads that rewrite the destination of a load in flight
  // --------------------------------------------------------------------------
  // Hardware loops of loads to one or two destinations run from the loop
  // buffer, alone and under host load on the DTCM. Loads write back in bundle
  // order, so no load waits for an older load of its own destination, and the
  // load-store ports present a request in every cycle of the loop: between
  // the first request and the last, a cycle with no request at either port is
  // an idle cycle, and a cycle in which every presented request is granted
  // ends one bundle. The LS1 pointer runs four banks from the LS0 pointer, so
  // the two slots never meet on a bank, and only the host can refuse them.
  // The last cases follow a load with results written at commit, a scalar, a
  // vector, and a vector load that keeps lanes of its destination, which
  // must wait for the load. They are judged by the model alone.
  localparam int WAW_TRIPS = 64;

  bit     ls_watch;
  longint ls_first;
  longint ls_idle;
  longint ls_idle_run;
  longint ls_done;
  longint ls_refused;

  task automatic watch_ls();
    ls_first    = -1;
    ls_idle     = 0;
    ls_idle_run = 0;
    ls_done     = 0;
    ls_refused  = 0;
    while (ls_watch) begin
      @(negedge env.ctl.clk);
      if (env.ctl.ls_req != 2'b00) begin
        if (ls_first < 0) ls_first = env.ctl.cycle;
        ls_idle += ls_idle_run;
        ls_idle_run = 0;
        if ((env.ctl.ls_req & ~env.ctl.ls_gnt) == 2'b00) ls_done++;
        else ls_refused++;
      end else if (ls_first >= 0) begin
        ls_idle_run++;
      end
    end
  endtask

  // One syllable of a loop body: a load on the LS0 pointer r6 or the LS1
  // pointer r8, or a result written at commit
  function logic [31:0] waw_syllable(string kind, int rd, bit ls1);
    int pointer = ls1 ? 8 : 6;
    case (kind)
      "LW": return cas_enc::m_imm("LW", rd, pointer, 2);
      "LD": return cas_enc::m_imm("LD", rd, pointer, 2);
      "VLD": return cas_enc::m_imm("VLD", rd, pointer, 1);
      "VLDP": return cas_enc::m_imm("VLD", rd, pointer, 1, 3);
      "ADDI": return cas_enc::i("ADDI", rd, 9, 1);
      "VPACK": return cas_enc::v1("VPACK8", rd, 2, 3);
      default: return cas_enc::v0("VADD", rd, 2, 3);
    endcase
  endfunction

  task automatic load_after_load();
    cas_waw_case cases[$];
    string results[$];
    cases.push_back(cas_waw_case::make("LW to one register", 1, 1, 0, '{"LW"}, '{5}, '{0}));
    cases.push_back(cas_waw_case::make("LW to two registers, two bundles", 2, 1, 0, '{"LW", "LW"},
                                       '{5, 7}, '{0, 1}));
    cases.push_back(cas_waw_case::make("LW to one register, two bundles", 2, 1, 0, '{"LW", "LW"},
                                       '{5, 5}, '{0, 1}));
    cases.push_back(cas_waw_case::make("LW and LW in two slots", 1, 1, 0, '{"LW", "LW"}, '{5, 7},
                                       '{0, 0}));
    cases.push_back(cas_waw_case::make("LD and VLD in two slots", 1, 1, 0, '{"LD", "VLD"},
                                       '{10, 1}, '{0, 0}));
    cases.push_back(cas_waw_case::make("VLD to one register", 1, 1, 0, '{"VLD"}, '{1}, '{0}));
    cases.push_back(cas_waw_case::make("VLD to two registers in two slots, two bundles", 2, 1, 0,
                                       '{"VLD", "VLD", "VLD", "VLD"}, '{1, 2, 2, 1},
                                       '{0, 0, 1, 1}));
    cases.push_back(cas_waw_case::make("unaligned VLD to one register", 1, 1, 4, '{"VLD"}, '{4},
                                       '{0}));
    cases.push_back(cas_waw_case::make("LW, then ADDI of its register", 2, 0, 0, '{"LW", "ADDI"},
                                       '{5, 5}, '{0, 1}));
    cases.push_back(cas_waw_case::make("VLD, then VADD of its register", 2, 0, 0,
                                       '{"VLD", "VADD"}, '{1, 1}, '{0, 1}));
    // VPACK8 writes its whole destination without reading it, so only the write check holds it
    cases.push_back(cas_waw_case::make("VLD, then VPACK8 to its register", 2, 0, 0,
                                       '{"VLD", "VPACK"}, '{1, 1}, '{0, 1}));
    cases.push_back(cas_waw_case::make("VLD, then a predicated VLD of its register", 2, 0, 0,
                                       '{"VLD", "VLDP"}, '{1, 1}, '{0, 1}));

    foreach (cases[number]) begin
      for (int loaded = 0; loaded < 2; loaded++) begin
        cas_waw_case item = cases[number];
        cas_prog prog = new();
        string label;
        bit reached;
        longint expected = 0;
        env.block_reset(8);
        random_predicates(prog);
        prog.li(6, 32'h0000_1000 + 32'(item.offset));
        prog.li(8, 32'h0000_1820 + 32'(item.offset));
        prog.li(9, 32'h0000_0100 + 32'(number));
        prog.add_ref(cas_enc::loopi(0, 0, WAW_TRIPS, 0), "waw_end", FIX_END);
        prog.stop();
        for (int bundle = 0; bundle < item.bundles; bundle++) begin
          bit ls1 = 0;
          bit loads = 0;
          foreach (item.kinds[index]) begin
            if (item.bundle_of[index] != bundle) continue;
            prog.add(waw_syllable(item.kinds[index], item.regs[index], ls1));
            if (!(item.kinds[index] inside {"ADDI", "VADD", "VPACK"})) begin
              ls1   = 1;
              loads = 1;
            end
          end
          prog.stop();
          if (loads) expected += WAW_TRIPS;
        end
        prog.label("waw_end");
        finish(prog);
        env.load_random_data(gen);
        ls_watch = 1;
        fork
          watch_ls();
        join_none
        if (loaded) run_under_load(prog, HOST_AREA, 64, 0, 100000, reached);
        else begin
          env.load_program(prog);
          env.run(prog, 100000, reached);
        end
        ls_watch = 0;
        @(negedge env.ctl.clk);
        if (reached) env.compare_state();
        if (loaded) label = {item.name, " under host load"};
        else label = item.name;
        results.push_back($sformatf("%s: %0d bundles ended in %0d cycles, %0d refused, %0d idle",
                                    label, ls_done, ls_done + ls_refused + ls_idle, ls_refused,
                                    ls_idle));
        env.checks++;
        if (ls_done != expected)
          env.error($sformatf("%s: %0d load bundles ended at the DTCM, %0d in the program",
                              item.name, ls_done, expected));
        if (item.judged) begin
          env.checks++;
          if (ls_idle != 0)
            env.error($sformatf("%s: %0d cycles with no load-store request", label, ls_idle));
        end
      end
    end
    foreach (results[index]) $display("load_after_load: %s", results[index]);
  endtask

  // --------------------------------------------------------------------------
  // Refused requests under load on one bank
  // --------------------------------------------------------------------------
  // Every access of the core and every host beat uses bank 0. Pointers step
  // by one bank row up in the first four bundles of the body and down in the
  // last four, so they return to their start on every iteration.
  task automatic dtcm_refusal();
    cas_prog prog = frame();
    logic [31:0] starts[4] = '{32'h2000, 32'h2204, 32'h2400, 32'h2604};
    string wide[$] = '{"LW", "SW", "LD", "SD", "LH", "SH", "VLD", "VST"};
    string narrow[$] = '{"LW", "SW", "LH", "SH", "VLD", "VST"};
    bit reached;
    edge_values(prog);
    random_predicates(prog);
    foreach (starts[index]) prog.li(1 + index, starts[index]);
    prog.add_ref(cas_enc::loopi(0, 0, 250, 0), "refusal_end", FIX_END);
    prog.stop();
    for (int bundle = 0; bundle < 8; bundle++) begin
      int chosen[2] = '{bundle % 4, (bundle + 2) % 4};
      int direction = (bundle < 4) ? 1 : -1;
      foreach (chosen[slot]) begin
        int pointer = chosen[slot];
        string name = (pointer % 2) ? narrow[gen.range(
            0, narrow.size()-1
        )] : wide[gen.range(
            0, wide.size()-1
        )];
        int size = (name == "LD" || name == "SD") ? 8 : (name == "LW" || name == "SW") ? 4 :
            (name == "LH" || name == "SH") ? 2 : 16;
        int imm = direction * 64 / size;
        int data;
        case (name)
          "LD": data = (slot == 0) ? 10 + 2 * gen.range(0, 2) : 16 + 2 * gen.range(0, 1);
          "SD": data = 10 + 2 * gen.range(0, 5);
          "LW", "LH": data = (slot == 0) ? gen.range(10, 15) : gen.range(16, 19);
          "VLD": data = 16 + 4 * slot + gen.range(0, 3);
          "VST": data = gen.range(1, 23);
          default: data = gen.range(10, 21);
        endcase
        prog.add(
            cas_enc::m_imm(
            name, data, 1 + pointer, imm, (name == "VLD" || name == "VST") ? gen.range(0, 7) : 0));
      end
      prog.add(cas_enc::r("ADD", 20 + bundle % 2, gen.range(10, 21), gen.range(10, 21)));
      prog.add(cas_enc::v0("VADD", gen.range(1, 7), gen.range(1, 23), gen.range(1, 23)));
      prog.stop();
    end
    prog.label("refusal_end");
    finish(prog);
    edge_data();
    run_under_load(prog, HOST_AREA, 64, 1, 200000, reached);
    judge_waits("dtcm_refusal", 0);
    if (reached) env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // LS0 and LS1 on one word under host load
  // --------------------------------------------------------------------------
  task automatic ls_overlap();
    cas_prog prog = frame();
    bit reached;
    edge_values(prog);
    prog.li(1, 32'h2800);
    prog.li(20, 32'h0000_0000);
    prog.one(cas_enc::pmov(3, 20));
    prog.li(20, 32'h0000_003C);
    prog.one(cas_enc::pmov(4, 20));
    prog.add_ref(cas_enc::loopi(0, 0, 400, 0), "overlap_end", FIX_END);
    prog.stop();

    // Every syllable post-increments its base, so the two slots of a bundle
    // need their own base registers even for one address. r1 and r4 hold the
    // word, r2 and r3 the word plus 2 and plus 4. The base moves one word a
    // turn, and the data changes in the scalar and vector slots.
    prog.add(cas_enc::i("ADDI", 1, 1, 8));
    prog.add(cas_enc::v0("VADD", 3, 3, 1));
    prog.add(cas_enc::v1("VXOR", 4, 4, 2));
    prog.stop();
    prog.one(cas_enc::i("ADDI", 4, 1, 0));

    // Load beside a store, then two stores of one word
    prog.add(cas_enc::i("ADDI", 2, 1, 2));
    prog.add(cas_enc::m_imm("LW", 20, 1, 0));
    prog.add(cas_enc::m_imm("SW", 12, 4, 0));
    prog.stop();
    prog.add(cas_enc::i("ADDI", 3, 1, 4));
    prog.add(cas_enc::m_imm("SW", 13, 1, 0));
    prog.add(cas_enc::m_imm("SH", 14, 2, 0));
    prog.stop();
    prog.add(cas_enc::i("ADDI", 12, 12, 1));
    prog.add(cas_enc::m_imm("SD", 12, 1, 0));
    prog.add(cas_enc::m_imm("SW", 14, 3, 0));
    prog.stop();

    // Vector stores that overlap by 14 bytes, one predicated, and a VLD beside a VST
    prog.add(cas_enc::i("ADDI", 13, 13, 3));
    prog.add(cas_enc::m_imm("VST", 3, 1, 0));
    prog.add(cas_enc::m_imm("VST", 4, 2, 0, 4));
    prog.stop();
    prog.add(cas_enc::i("ADDI", 14, 14, 5));
    prog.add(cas_enc::m_imm("VLD", 5, 2, 0));
    prog.add(cas_enc::m_imm("VST", 3, 1, 0));
    prog.stop();

    // Pair load beside a byte store, store beside a later load, equal stores
    prog.add(cas_enc::m_imm("LD", 20, 1, 0));
    prog.add(cas_enc::m_imm("SB", 13, 3, 0));
    prog.stop();
    prog.add(cas_enc::m_imm("VST", 4, 3, 0));
    prog.add(cas_enc::m_imm("LW", 22, 1, 0));
    prog.stop();
    prog.add(cas_enc::m_imm("SW", 14, 1, 0));
    prog.add(cas_enc::m_imm("SW", 13, 4, 0));
    prog.stop();

    // A VST with every lane off beside a store to the same bytes
    prog.add(cas_enc::m_imm("SW", 12, 4, 0));
    prog.add(cas_enc::m_imm("VST", 5, 1, 0, 3));
    prog.stop();
    prog.label("overlap_end");
    finish(prog);
    edge_data();
    run_under_load(prog, HOST_AREA, 64, 0, 200000, reached);
    judge_waits("ls_overlap", 0, 0);
    if (reached) env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // Register bus starvation
  // --------------------------------------------------------------------------
  // One-beat write with AW and W together and BREADY held high. Returns the
  // cycles from the W handshake to BVALID.
  task automatic timed_write(logic [31:0] addr, logic [31:0] value, output int latency,
                             output logic [1:0] resp);
    virtual cas_tb_axi_if vif = env.host.vif;
    bit address_done = 0;
    bit data_done = 0;
    @(negedge vif.clk);
    vif.awid    = 4'hA;
    vif.awaddr  = addr;
    vif.awlen   = 8'd0;
    vif.awsize  = 3'd2;
    vif.awburst = 2'd1;
    vif.awvalid = 1'b1;
    vif.wdata   = value;
    vif.wstrb   = 4'hF;
    vif.wlast   = 1'b1;
    vif.wvalid  = 1'b1;
    vif.bready  = 1'b1;
    while (!(address_done && data_done)) begin
      #(cas_host::SETTLE);
      if (vif.awready) address_done = 1;
      if (vif.wready) data_done = 1;
      @(negedge vif.clk);
      if (address_done) vif.awvalid = 1'b0;
      if (data_done) vif.wvalid = 1'b0;
    end
    latency = 0;
    forever begin
      #(cas_host::SETTLE);
      if (vif.bvalid) break;
      @(negedge vif.clk);
      latency++;
    end
    resp = vif.bresp;
    @(negedge vif.clk);
    vif.bready = 1'b0;
  endtask

  // A user loop reads LOOP0_COUNT in every bundle while the host halts it
  task automatic regbus_starve();
    cas_prog prog = frame();
    logic [31:0] user_code;
    logic [31:0] value;
    logic [1:0] resp;
    int idle_latency;
    int latency;
    bit left_halt;
    edge_values(prog);
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_STATUS));
    prog.li(20, 32'h0000_0002);
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP);
    user_code = prog.here() + 32'd24;
    prog.li(20, user_code);
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    prog.one(cas_enc::rett());
    while (prog.here() < user_code) prog.one(cas_enc::nop());
    prog.li(R_ADDR, env.LOOP + 32'(cas_pkg::LOOP_COUNT));
    prog.li(20, 32'd6000);
    prog.add_ref(cas_enc::loopr(0, 0, 20, 0), "starve_end", FIX_END);
    prog.stop();
    prog.add(cas_enc::m_imm("LW", 20, R_ADDR, 0));
    prog.add(cas_enc::i("ADDI", 21, 21, 1));
    prog.stop();
    prog.label("starve_end");
    finish(prog);
    edge_data();
    env.load_program(prog);

    // Latency with the core halted and the bus idle
    env.host.stall_percent = 0;
    timed_write(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd1, idle_latency, resp);
    env.expect_equal("HALT while halted, response", resp, RESP_OKAY);
    $display("regbus_starve: DBG_CTRL write answered %0d cycles after W with the bus idle",
             idle_latency);

    env.begin_run(prog);
    for (int halt = 0; halt < 3; halt++) begin
      int halt_cycles = 0;
      repeat (150 + gen.range(0, 150)) @(negedge env.ctl.clk);
      env.expect_equal($sformatf("core running before halt %0d", halt), env.ctl.halted, 1'b0);
      timed_write(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd1, latency, resp);
      env.expect_equal($sformatf("halt %0d response", halt), resp, RESP_OKAY);
      while (!env.ctl.halted && halt_cycles < 1000) begin
        @(negedge env.ctl.clk);
        halt_cycles++;
      end
      $display("regbus_starve: halt %0d answered after %0d cycles, halted %0d cycles later", halt,
               latency, halt_cycles);
      env.checks++;
      if (latency > idle_latency + 4) begin
        env.error($sformatf(
                  "halt %0d: write answered after %0d cycles, idle %0d plus 4 core cycles allowed",
                  halt,
                  latency,
                  idle_latency
                  ));
      end
      env.checks++;
      if (halt_cycles > 32)
        env.error($sformatf("halt %0d: core still running after %0d cycles", halt, halt_cycles));
      repeat (8) @(negedge env.ctl.clk);
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
      env.expect_equal($sformatf("DBG_STATUS after halt %0d", halt), value, 32'h3);
      env.compare_state(32'h0, 32'h0, 0);
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    end
    env.wait_stop(100000, left_halt);
    repeat (8) @(negedge env.ctl.clk);
    env.sb.armed = 0;
    env.expect_equal("model at the end", env.model.pc, prog.addr_of("end"));
    env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // MPU writes that meet accesses and fetches
  // --------------------------------------------------------------------------
  task automatic mpu_sync();
    cas_prog prog = frame();
    logic [31:0] handler = prog.addr_of("handler");
    logic [31:0] other_handler;
    logic [31:0] restore;
    logic [31:0] limit_granule;
    edge_values(prog);
    mpu_region(prog, 0, cas_pkg::ITCM_BASE, cas_pkg::ITCM_BASE + 32'hFFC0, 3'b101, 24'o0);
    mpu_region(prog, 1, 32'h0, 32'h7FC0, 3'b011, 24'o0);
    mpu_region(prog, 2, 32'h8000, 32'h8040, 3'b011, 24'o0);
    prog.li(R_ADDR, env.MPU);
    prog.one(cas_enc::u("MOVI", 20, 1));
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));

    // MPU_CONFLICT with a store, a store in LS0 and a load. The handler
    // reuses R_ADDR, so the region address is kept in r25.
    prog.li(25, env.MPU + 32'h124);
    prog.li(20, 32'h8000);
    prog.li(4, 32'h8040);
    prog.one(cas_enc::u("MOVI", R_SKIP, 8));
    prog.add(cas_enc::m_imm("SW", 20, 25, 0));
    prog.add(cas_enc::m_imm("SW", 12, 4, 0));
    prog.stop();
    prog.add(cas_enc::m_imm("SW", 13, 4, 0));
    prog.add(cas_enc::m_imm("SW", 20, 25, 0));
    prog.stop();
    prog.add(cas_enc::m_imm("VLD", 7, 4, 0));
    prog.add(cas_enc::m_imm("SW", 20, 25, 0));
    prog.stop();

    // A VST with every lane off makes no access, so the shrink commits and
    // the load right after it is denied
    prog.li(21, 32'h0);
    prog.one(cas_enc::pmov(3, 21));
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.add(cas_enc::m_imm("SW", 20, 25, 0));
    prog.add(cas_enc::m_imm("VST", 3, 4, 0, 3));
    prog.stop();
    prog.one(cas_enc::m_imm("LW", 21, 4, 0));

    // Unaligned VLD into the denied granule at every offset, and VST
    for (int offset = 0; offset < 16; offset += 2) begin
      prog.li(4, 32'h8030 + 32'(offset));
      prog.one(cas_enc::u("MOVI", R_SKIP, (offset == 0) ? 0 : 4));
      prog.one(cas_enc::m_imm("VLD", 11, 4, 0));
      prog.one(cas_enc::m_imm("VST", 2, 4, 0));
    end

    // Tail stores of 1 to 7 lanes that end at the region limit, by loop
    // mask and by predicate, then a predicate one lane too wide
    for (int lanes = 1; lanes < 8; lanes++) begin
      string tail_end = $sformatf("tail_%0d", lanes);
      prog.li(4, 32'h8040 - 32'(2 * lanes));
      prog.li(20, 32'(lanes));
      prog.add_ref(cas_enc::loopr(0, 1, 20, 0), tail_end, FIX_END);
      prog.stop();
      prog.one(cas_enc::m_imm("VST", 4 + lanes % 3, 4, 0));
      prog.label(tail_end);
      prog.li(20, 32'((1 << lanes) - 1));
      prog.one(cas_enc::pmov(5, 20));
      prog.one(cas_enc::m_imm("VST", 1 + lanes % 3, 4, 0, 5));
      prog.li(20, 32'((2 << lanes) - 1));
      prog.one(cas_enc::pmov(5, 20));
      prog.one(cas_enc::u("MOVI", R_SKIP, 4));
      prog.one(cas_enc::m_imm("VST", 1 + lanes % 3, 4, 0, 5));
    end

    // A second handler that counts its entries in r23
    prog.add_ref(cas_enc::j("J", 0), "after_other", FIX_J);
    prog.stop();
    other_handler = prog.here();
    prog.li(R_ADDR, env.TRAP);
    prog.one(cas_enc::m_imm("LW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::r("ADD", R_SCRATCH, R_SCRATCH, R_SKIP));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::i("ADDI", 23, 23, 1));
    prog.one(cas_enc::rett());
    prog.label("after_other");

    // TVEC written, then a trap in the next bundle: TRAP, a misaligned load
    // and a fetch back to the first handler
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(20, other_handler);
    prog.li(21, handler);
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    prog.one(cas_enc::trap(12'h077));
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(22, 32'h2002);
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    prog.one(cas_enc::m_imm("LW", 19, 22, 0));
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    prog.one(cas_enc::m_imm("SW", 21, R_ADDR, 0));
    prog.one(cas_enc::trap(12'h078));

    // Shrinking the code region removes execute from the very next bundle.
    // The handler returns to a routine before it that widens the region.
    prog.add_ref(cas_enc::j("J", 0), "shrink", FIX_J);
    prog.stop();
    restore = prog.here();
    prog.li(R_ADDR, env.MPU + 32'h104);
    prog.li(20, cas_pkg::ITCM_BASE + 32'hFFC0);
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    prog.one(cas_enc::u("MOVI", R_RETURN, 0));
    prog.add_ref(cas_enc::j("J", 0), "widened", FIX_J);
    prog.stop();
    prog.label("shrink");
    limit_granule = (prog.here() + 32'd127) & ~32'd63;
    prog.li(R_RETURN, restore);
    prog.li(R_ADDR, env.MPU + 32'h104);
    prog.li(20, limit_granule - 32'd64);
    while (prog.here() < limit_granule - 32'd4) prog.one(cas_enc::nop());
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    while (prog.here() < limit_granule + 32'd64) prog.one(cas_enc::i("ADDI", 21, 21, 1));
    prog.label("widened");

    // MPU off so the host can read every word back
    prog.li(R_ADDR, env.MPU);
    prog.one(cas_enc::m_imm("SW", 0, R_ADDR, 0));
    finish(prog);
    edge_data();
    begin
      logic [31:0] words[$];
      for (int index = 0; index < 32; index++) words.push_back(32'hA5A5_0000 + 32'(index));
      env.load_data(32'h8000, words);
    end
    env.run_and_compare(prog);
    expect_causes('{3, 4, 5, 6, 8, 9});
    env.expect_equal("entries of the second handler", env.model.r[23], 32'd2);
  endtask

  // --------------------------------------------------------------------------
  // Host accesses under the MPU and its lock
  // --------------------------------------------------------------------------
  // Region written by the host and mirrored in the model
  task automatic host_region(int region, logic [31:0] base, logic [31:0] limit, logic [2:0] sup,
                             logic [23:0] user);
    logic [31:0] addr = env.MPU + 32'h100 + 32'(16 * region);
    env.host.poke(addr, {base[31:6], 6'd1});
    env.host.poke(addr + 32'h4, {limit[31:6], 6'd0});
    env.host.poke(addr + 32'h8, {29'd0, sup});
    env.host.poke(addr + 32'hC, {8'd0, user});
    env.model.rgn_base[region]  = {base[31:6], 6'd1};
    env.model.rgn_limit[region] = {limit[31:6], 6'd0};
    env.model.rgn_sup[region]   = {29'd0, sup};
    env.model.rgn_user[region]  = {8'd0, user};
  endtask

  // Expected response of a host word beat under the model's MPU
  function automatic logic [1:0] host_expect(logic [31:0] addr, bit write, logic [2:0] domain);
    for (int lane = 0; lane < 4; lane++) begin
      if (!env.model.mpu_byte_ok(addr + 32'(lane), write ? 1 : 0, 0, domain)) return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

  // One INCR write and one INCR read of whole words, checked beat by beat
  task automatic host_mpu_pass(logic [31:0] addr, int beats, logic [2:0] domain, string what,
                               ref logic [31:0] memory[logic [31:0]]);
    logic [31:0] data[$];
    logic [3:0] strobes[$];
    logic [1:0] resps[$];
    logic [1:0] resp;
    logic [1:0] worst = RESP_OKAY;
    for (int beat = 0; beat < beats; beat++) begin
      logic [31:0] word_addr = addr + 32'(4 * beat);
      data.push_back(env.host.next());
      strobes.push_back(4'hF);
      if (host_expect(word_addr, 1, domain) == RESP_OKAY) begin
        memory[word_addr] = data[beat];
        if (word_addr < 32'h8000) env.model.set_dtcm_word(word_addr, data[beat]);
      end else begin
        worst = RESP_SLVERR;
      end
    end
    env.host.write_burst(addr, data, strobes, resp);
    env.expect_equal($sformatf("%s: write response", what), resp, worst);
    env.host.read_burst(addr, beats, data, resps);
    foreach (data[beat]) begin
      logic [31:0] word_addr = addr + 32'(4 * beat);
      logic [ 1:0] expected = host_expect(word_addr, 0, domain);
      env.expect_equal($sformatf("%s: read %08h", what, word_addr), {resps[beat], data[beat]}, {
                       expected, (expected == RESP_OKAY) ? memory[word_addr] : 32'h0});
    end
  endtask

  task automatic host_mpu();
    logic [31:0] memory[logic [31:0]];
    logic [31:0] value;
    logic [1:0] resp;
    logic [31:0] words[$];
    cas_prog prog = new();

    // A program that rewrites an MPU region after the lock
    prog.li(1, 32'h2000);
    prog.li(R_ADDR, env.MPU + 32'h140);
    prog.li(20, 32'h0001_2341);
    prog.li(21, 32'h0001_2FC0);
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 1));
    prog.one(cas_enc::m_imm("SW", 21, R_ADDR, -1));
    prog.one(cas_enc::m_imm("LW", 22, R_ADDR, 1));
    prog.one(cas_enc::m_imm("LW", 23, R_ADDR, 0));
    prog.one(cas_enc::m_imm("SW", 23, 1, 1));
    finish(prog);
    env.load_random_data(gen);
    env.load_program(prog);
    for (int index = 0; index < 192; index++) words.push_back(env.host.next());
    env.host.write_words(32'h8F00, words);
    foreach (words[index]) memory[32'h8F00+32'(4*index)] = words[index];
    env.host.poke(cas_pkg::ITCM_BASE + 32'hFF00, 32'h0BAD_C0DE);
    for (logic [31:0] addr = 0; addr < 32'h100; addr += 4)
      memory[addr] = env.model.get_dtcm_word(addr);

    // Domain 2 may write the data area, only read 0x9000 to 0x90FF and
    // write 0x9100 to 0x913F. Domain 1 may only read the data area.
    host_region(0, cas_pkg::ITCM_BASE, cas_pkg::ITCM_BASE + 32'hFFC0, 3'b101, 24'o00000000);
    host_region(1, 32'h0, 32'h7FC0, 3'b011, 24'o00000310);
    host_region(2, 32'h9000, 32'h90C0, 3'b011, 24'o00000100);
    host_region(3, 32'h9100, 32'h9100, 3'b011, 24'o00000300);
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_HOST_DOMAIN), 32'd2);
    env.host.poke(env.MPU + 32'(cas_pkg::MPU_CTRL), 32'd1);
    env.model.mpu_ctrl = 32'd1;

    host_mpu_pass(32'h90F0, 16, 2, "domain 2 across a read-only limit", memory);
    host_mpu_pass(32'h9130, 8, 2, "domain 2 past the last region", memory);
    host_mpu_pass(32'h00C0, 16, 2, "domain 2 in the data area", memory);
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_HOST_DOMAIN), 32'd1);
    host_mpu_pass(32'h0080, 16, 1, "domain 1 in the data area", memory);
    host_mpu_pass(32'h9100, 8, 1, "domain 1 in the region of domain 2", memory);

    // ITCM beats are checked too, control registers are not
    env.host.read32(cas_pkg::ITCM_BASE, value, resp);
    env.expect_equal("ITCM read denied to the host", {resp, value}, {RESP_SLVERR, 32'h0});
    env.host.write32(cas_pkg::ITCM_BASE + 32'hFF00, 32'hDEAD_BEEF, resp);
    env.expect_equal("ITCM write denied to the host", resp, RESP_SLVERR);
    env.host.read32(env.SYS + 32'(cas_pkg::SYS_ID), value, resp);
    env.expect_equal("SYS_ID under a denying MPU", {resp, value}, {RESP_OKAY, cas_pkg::SYS_ID_VALUE
                     });

    // Byte and halfword strobes in an allowed and a denied word
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_HOST_DOMAIN), 32'd2);
    begin
      logic [31:0] data[$] = '{32'h1122_3344, 32'h5566_7788};
      logic [3:0] strobes[$] = '{4'b1000, 4'b0011};
      env.host.write_burst(32'h913C, data, strobes, resp);
      env.expect_equal("strobed write across the region end", resp, RESP_SLVERR);
      memory[32'h913C][31:24] = 8'h11;
      env.host.peek(32'h913C, value);
      env.expect_equal("strobed byte in the allowed word", value, memory[32'h913C]);
    end

    // Lock: host writes to the MPU and SYS_HOST_DOMAIN are refused
    env.host.poke(env.MPU + 32'(cas_pkg::MPU_CTRL), 32'd3);
    env.model.mpu_ctrl = 32'd3;
    env.host.write32(env.MPU + 32'(cas_pkg::MPU_CTRL), 32'd0, resp);
    env.expect_equal("MPU_CTRL write under lock", resp, RESP_SLVERR);
    env.host.write32(env.MPU + 32'h114, 32'h0000_FFC0, resp);
    env.expect_equal("region limit write under lock", resp, RESP_SLVERR);
    env.host.write32(env.MPU + 32'h12C, 32'h00FF_FFFF, resp);
    env.expect_equal("region permission write under lock", resp, RESP_SLVERR);
    env.host.write32(env.SYS + 32'(cas_pkg::SYS_HOST_DOMAIN), 32'd1, resp);
    env.expect_equal("SYS_HOST_DOMAIN write under lock", resp, RESP_SLVERR);
    env.host.peek(env.MPU + 32'(cas_pkg::MPU_CTRL), value);
    env.expect_equal("MPU_CTRL under lock", value, 32'd3);
    env.host.peek(env.MPU + 32'h114, value);
    env.expect_equal("region 1 limit under lock", value, env.model.rgn_limit[1]);
    env.host.peek(env.MPU + 32'h12C, value);
    env.expect_equal("region 2 user permissions under lock", value, env.model.rgn_user[2]);
    env.host.peek(env.SYS + 32'(cas_pkg::SYS_HOST_DOMAIN), value);
    env.expect_equal("SYS_HOST_DOMAIN under lock", value, 32'd2);
    host_mpu_pass(32'h9100, 4, 2, "domain 2 under lock", memory);

    // The core still writes the MPU under the lock
    begin
      bit reached;
      env.run(prog, 20000, reached);
      if (reached) env.compare_state(32'h0, 32'h100);
      env.host.peek(env.MPU + 32'h140, value);
      env.expect_equal("region 4 base written by the core", value, env.model.rgn_base[4]);
      env.host.peek(env.MPU + 32'h144, value);
      env.expect_equal("region 4 limit written by the core", value, env.model.rgn_limit[4]);
    end

    // Only a block reset clears the lock
    env.block_reset();
    env.host.peek(env.MPU + 32'(cas_pkg::MPU_CTRL), value);
    env.expect_equal("MPU_CTRL after block reset", value, 32'd0);
    env.host.peek(env.SYS + 32'(cas_pkg::SYS_HOST_DOMAIN), value);
    env.expect_equal("SYS_HOST_DOMAIN after block reset", value, 32'd0);
    foreach (memory[addr]) begin
      if (addr >= 32'h8F00) begin
        env.host.peek(addr, value);
        env.expect_equal($sformatf("word %08h after block reset", addr), value, memory[addr]);
      end
    end
    env.host.peek(cas_pkg::ITCM_BASE + 32'hFF00, value);
    env.expect_equal("ITCM word after the refused write", value, 32'h0BAD_C0DE);
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // Narrow host DTCM accesses
  // --------------------------------------------------------------------------
  task automatic host_narrow();
    logic [31:0] words[$];
    logic [31:0] base = 32'hA000;
    env.load_random_data(gen);
    for (int index = 0; index < 1024; index++) words.push_back(env.host.next());
    env.load_data(base, words);

    // Byte and halfword writes of every burst type, then reads of every size
    for (int index = 0; index < 24; index++) begin
      int size = index % 2;
      int burst = (index / 2) % 3;
      int beats = (burst == 2) ? (2 << (index % 4)) : 1 + int'(env.host.next() % 16);
      logic [31:0] start = base + 32'(128 * index) + 32'(env.host.next() % 64);
      logic [31:0] data[$];
      logic [3:0] strobes[$];
      logic [1:0] resp;
      start &= ~32'((1 << size) - 1);
      for (int beat = 0; beat < beats; beat++) begin
        logic [31:0] addr = beat_addr(start, size, beats, burst, beat);
        logic [ 3:0] lanes = beat_lanes(addr, size);
        logic [ 3:0] strobe = (index % 4 < 2) ? lanes : lanes & 4'(env.host.next());
        logic [31:0] word = env.host.next();
        data.push_back(word);
        strobes.push_back(strobe);
        for (int lane = 0; lane < 4; lane++) begin
          if (strobe[lane]) expected_bytes[{addr[31:2], 2'(lane)}] = word[8*lane+:8];
        end
      end
      env.host.write_burst(start, data, strobes, resp, 3'(size), 2'(burst));
      env.expect_equal($sformatf("response of narrow write %0d", index), resp, RESP_OKAY);
    end
    for (int index = 0; index < 36; index++) begin
      int size = index % 3;
      int burst = (index / 3) % 3;
      int beats = (burst == 2) ? (2 << (index % 4)) : 1 + int'(env.host.next() % 16);
      logic [31:0] start = base + 32'(env.host.next() % 3000);
      logic [31:0] data[$];
      logic [1:0] resps[$];
      start &= ~32'((1 << size) - 1);
      for (int pass = 0; pass < 2; pass++) begin
        env.host.read_burst(start, beats, data, resps, 3'(size), 2'(burst));
        foreach (data[beat]) begin
          logic [31:0] addr = beat_addr(start, size, beats, burst, beat);
          logic [ 3:0] lanes = beat_lanes(addr, size);
          env.expect_equal($sformatf("response of narrow read %0d", index), resps[beat], RESP_OKAY);
          for (int lane = 0; lane < 4; lane++) begin
            if (lanes[lane]) begin
              env.expect_equal(
                  $sformatf(
                  "DTCM byte %08h of read %0d pass %0d", {addr[31:2], 2'(lane)}, index, pass),
                  data[beat][8*lane+:8], expected_byte({addr[31:2], 2'(lane)}));
            end
          end
        end
      end
    end

    // Whole words afterwards, twice
    for (int pass = 0; pass < 2; pass++) begin
      logic [31:0] seen[$];
      env.host.read_words(base, 1024, seen);
      foreach (seen[index]) begin
        logic [31:0] addr = base + 32'(4 * index);
        logic [31:0] expected;
        for (int lane = 0; lane < 4; lane++) expected[8*lane+:8] = expected_byte(addr + 32'(lane));
        env.expect_equal($sformatf("word %08h after narrow accesses, pass %0d", addr, pass),
                         seen[index], expected);
      end
    end
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // Random programs with the MPU enabled
  // --------------------------------------------------------------------------
  task automatic random_mpu();
    gen.mpu_random = 1;
    random_program(400);
    env.checks++;
    if (env.model.mpu_ctrl[0] !== 1'b1) env.error("random_mpu: the MPU was not left enabled");
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "dtcm_load": dtcm_load();
      "load_after_load": load_after_load();
      "dtcm_refusal": dtcm_refusal();
      "ls_overlap": ls_overlap();
      "regbus_starve": regbus_starve();
      "mpu_sync": mpu_sync();
      "host_mpu": host_mpu();
      "host_narrow": host_narrow();
      "random_mpu": random_mpu();
      default: super.run_test(name, known);
    endcase
  endtask
endclass

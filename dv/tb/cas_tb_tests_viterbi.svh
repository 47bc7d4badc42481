// ============================================================================
// cas_tb_tests_viterbi.svh : VVACS and decision store scenarios
// ============================================================================
class cas_viterbi_tests extends cas_debug_tests;
  localparam logic [31:0] SOFT_AREA = 32'h3000;
  localparam logic [31:0] METRIC_AREA = 32'h3400;
  localparam logic [31:0] DECISION_AREA = 32'h3800;
  localparam logic [31:0] VECTOR_AREA = 32'h4000;
  localparam logic [31:0] SCALAR_AREA = 32'h4400;
  localparam logic [31:0] STORE_AREA = 32'h4800;
  localparam logic [31:0] MERGE_AREA = 32'h5000;
  localparam logic [31:0] MERGE_DECISIONS = 32'h5400;
  localparam logic [31:0] MERGE_END = 32'h5800;
  localparam logic [31:0] NEIGHBOUR_AREA = 32'h5800;
  localparam int MERGE_CASES = 80;
  localparam int MERGE_STEPS = 8;

  typedef enum {
    PAIR_LOW_HIGH,
    PAIR_HIGH_LOW,
    PAIR_SAME_HALF,
    PAIR_BANK_WORD,
    PAIR_OTHER_BANK,
    PAIR_OTHER_ROW,
    PAIR_BYTE_HALF,
    PAIR_WORD_HALF,
    PAIR_LOAD_STORE,
    PAIR_STORE_LOAD
  } pair_e;

  typedef struct {
    string       name;
    bit          store;
    int          size;
    logic [31:0] addr;
    logic [31:0] value;
  } access_t;

  // One expected LS request inside the merge area
  typedef struct {
    int          port;
    logic [31:0] addr;
    logic [7:0]  be;
    logic [63:0] data;
    bit          store_only;
    bit          data_known;
    bit          model_data;
  } merge_req_t;

  merge_req_t merge_expect [$];
  string      merge_names  [$];
  int         merge_counts [$];
  int         merge_merged;

  function new(cas_env env, int seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Data and register set-up
  // --------------------------------------------------------------------------
  function logic [31:0] soft_word(int l0, int l1, int l2, int ignored = 0);
    return {8'(ignored), 8'(l2), 8'(l1), 8'(l0)};
  endfunction

  function logic [31:0] random_soft();
    int extremes[4] = '{-128, 127, -127, 0};
    int value[3];
    foreach (value[n]) value[n] = gen.chance(25) ? extremes[gen.range(0, 3)] : gen.range(-128, 127);
    return soft_word(value[0], value[1], value[2], gen.range(0, 255));
  endfunction

  // Every vector register from VECTOR_AREA, and r10 to r23, r25 and r31 from
  // SCALAR_AREA
  function void prime(cas_prog prog);
    prog.li(1, VECTOR_AREA);
    prog.li(4, VECTOR_AREA + 32'd256);
    for (int index = 0; index < 16; index++) begin
      prog.add(cas_enc::m_imm("VLD", index, 1, 1));
      prog.add(cas_enc::m_imm("VLD", index + 16, 4, 1));
      prog.stop();
    end
    prog.li(1, SCALAR_AREA);
    for (int index = 10; index < 24; index++) prog.one(cas_enc::m_imm("LW", index, 1, 1));
    prog.one(cas_enc::m_imm("LW", 25, 1, 1));
    prog.one(cas_enc::m_imm("LW", 31, 1, 1));
  endfunction

  // Bank of eight registers from eight rows of lanes
  task automatic bank_data(logic [31:0] addr, logic [15:0] lanes[64]);
    logic [31:0] words[$];
    for (int index = 0; index < 32; index++) words.push_back({lanes[2*index+1], lanes[2*index]});
    env.load_data(addr, words);
  endtask

  function void load_bank(cas_prog prog, int first, logic [31:0] addr);
    prog.li(1, addr);
    for (int index = 0; index < 8; index++) prog.one(cas_enc::m_imm("VLD", first + index, 1, 1));
  endfunction

  task automatic random_vectors();
    logic [31:0] words[$];
    env.load_random_data(gen);
    for (int index = 0; index < 128; index++) begin
      logic [15:0] low = 16'(gen.next());
      logic [15:0] high = 16'(gen.next());
      // Some lanes next to the wrap points
      if (gen.chance(20)) low = 16'h8000 + 16'(gen.range(-300, 300));
      if (gen.chance(20)) high = 16'(gen.range(-300, 300));
      words.push_back({high, low});
    end
    env.load_data(VECTOR_AREA, words);
    words.delete();
    for (int index = 0; index < 16; index++) words.push_back(random_soft());
    env.load_data(SCALAR_AREA, words);
  endtask

  // One trellis step, four bundles in group order, with the soft bits of the
  // next step loaded and the decisions of the last step stored as words
  function void kernel_step(cas_prog prog, int old_bank, int new_bank, int soft_reg, int next_soft,
                            bit first);
    for (int group = 0; group < 4; group++) begin
      prog.add(cas_enc::vvacs(new_bank + 2 * group, old_bank + group, soft_reg, 16 + group, group));
      if (group == 0) prog.add(cas_enc::m_imm("LW", next_soft, 5, 1));
      if (group == 1 && !first) begin
        prog.add(cas_enc::m_imm("SH", 18, 4, 2));
        prog.add(cas_enc::m_imm("SH", 19, 6, 2));
      end
      if (group == 3) begin
        prog.add(cas_enc::m_imm("SH", 16, 4, 2));
        prog.add(cas_enc::m_imm("SH", 17, 6, 2));
      end
      prog.stop();
    end
  endfunction

  // Pointers of kernel_step: r5 soft bits, r4 and r6 the two halves of the
  // decision words
  function void kernel_pointers(cas_prog prog, logic [31:0] decisions);
    prog.li(5, SOFT_AREA);
    prog.li(4, decisions);
    prog.li(6, decisions + 32'd2);
  endfunction

  // --------------------------------------------------------------------------
  // Trellis steps in unaligned banks, every group, metrics across the wraps
  // --------------------------------------------------------------------------
  // Banks v2-v9 and v10-v17 run twelve steps from metrics next to 2^15, banks
  // v24-v31 and v16-v23 eight steps from metrics next to 0, with the upper
  // old register of group 3 at v31. A last step reads the odd bank v19-v26.
  // Then three steps give all-zero, all-one and tied decisions.
  task automatic vvacs_steps();
    cas_prog prog = frame();
    logic [15:0] lanes[64];
    logic [31:0] words[$];
    env.load_random_data(gen);
    for (int index = 0; index < 40; index++) begin
      case (index)
        0: words.push_back(soft_word(-128, -128, -128, 8'hA5));
        1: words.push_back(soft_word(127, 127, 127));
        2: words.push_back(soft_word(-128, 127, -128, 8'hFF));
        3: words.push_back(soft_word(127, -128, 127));
        default: words.push_back(random_soft());
      endcase
    end
    env.load_data(SOFT_AREA, words);
    foreach (lanes[state]) lanes[state] = 16'h7F00 + 16'(gen.range(0, 511));
    bank_data(METRIC_AREA, lanes);
    foreach (lanes[state]) lanes[state] = 16'(gen.range(-256, 255));
    bank_data(METRIC_AREA + 32'd128, lanes);

    load_bank(prog, 2, METRIC_AREA);
    load_bank(prog, 24, METRIC_AREA + 32'd128);
    kernel_pointers(prog, DECISION_AREA);
    prog.one(cas_enc::m_imm("LW", 11, 5, 1));
    for (int step = 0; step < 12; step++) begin
      kernel_step(prog, (step % 2) ? 10 : 2, (step % 2) ? 2 : 10, (step % 2) ? 12 : 11,
                  (step % 2) ? 11 : 12, step == 0);
    end
    for (int step = 0; step < 8; step++) begin
      kernel_step(prog, (step % 2) ? 16 : 24, (step % 2) ? 24 : 16, (step % 2) ? 12 : 11,
                  (step % 2) ? 11 : 12, 0);
    end
    kernel_step(prog, 19, 0, 11, 12, 0);

    // Upper old metrics 2,000 below and above the lower ones give decisions
    // all 0 and all 1, and equal metrics with zero soft bits give ties
    prog.li(21, 32'd2000);
    prog.one(cas_enc::v0("VBCAST", 20, 21, 0));
    prog.li(13, soft_word(0, 0, 0, 8'h7F));
    for (int group = 0; group < 4; group++) prog.one(cas_enc::v1("VSUB", 6 + group, 2 + group, 20));
    for (int group = 0; group < 4; group++)
      prog.one(cas_enc::vvacs(10 + 2 * group, 2 + group, 12, 16 + group, group));
    for (int group = 0; group < 4; group++) prog.one(cas_enc::v1("VADD", 6 + group, 2 + group, 20));
    for (int group = 0; group < 4; group++)
      prog.one(cas_enc::vvacs(10 + 2 * group, 2 + group, 11, 16 + group, group));
    for (int group = 0; group < 4; group++) prog.one(cas_enc::v1("VMOV", 6 + group, 2 + group, 0));
    for (int group = 0; group < 4; group++)
      prog.one(cas_enc::vvacs(10 + 2 * group, 2 + group, 13, 16 + group, group));
    finish(prog);
    env.run_and_compare(prog);
  endtask

  // --------------------------------------------------------------------------
  // Producers and consumers at distances 1 to 5
  // --------------------------------------------------------------------------
  function void fill(cas_prog prog, int bundles);
    for (int index = 0; index < bundles; index++) prog.one(cas_enc::i("ADDI", 25, 25, 1));
  endfunction

  task automatic vvacs_hazards();
    cas_prog prog = frame();
    logic [31:0] marks[$];
    int mark_copy[logic [31:0]][$];
    bit reached;
    random_vectors();
    prime(prog);
    prog.li(1, VECTOR_AREA + 32'd512);
    prog.li(5, SCALAR_AREA + 32'd64);
    for (int distance = 1; distance <= 5; distance++) begin
      // VVACS to VVACS on the lower and upper old register and the soft bits
      for (int half = 0; half < 2; half++) begin
        prog.one(cas_enc::vvacs(10, 2, 11, 16, distance % 4));
        fill(prog, distance - 1);
        prog.one(cas_enc::vvacs(20, 10 + half, 12, 17, (distance + 1) % 4));
        prog.one(cas_enc::vvacs(10, 2 + half, 13, 18, distance % 4));
        fill(prog, distance - 1);
        prog.one(cas_enc::vvacs(20, 6 + half, 14, 19, (distance + 2) % 4));
        prog.one(cas_enc::vvacs(12, 2 + half, 15, 16 + half, (distance + 3) % 4));
        fill(prog, distance - 1);
        prog.one(cas_enc::vvacs(20, 1, 16 + half, 18, distance % 4));
      end

      // Other producers of each source
      prog.add(cas_enc::v1("VADD", 3, 3, 4));
      prog.add(cas_enc::r("ADD", 11, 11, 12));
      prog.stop();
      fill(prog, distance - 1);
      prog.one(cas_enc::vvacs(20, 3, 11, 16, 1));
      prog.add(cas_enc::v0("VMAC", 6, 1, 2));
      prog.add(cas_enc::r("MUL", 12, 12, 13));
      prog.stop();
      fill(prog, distance - 1);
      prog.one(cas_enc::vvacs(20, 2, 12, 17, 2));
      prog.add(cas_enc::m_imm("VLD", 8, 1, 1));
      prog.add(cas_enc::m_imm("LW", 13, 5, 1));
      prog.stop();
      fill(prog, distance - 1);
      prog.one(cas_enc::vvacs(22, 4, 13, 18, 3));
      prog.add(cas_enc::v1("VRADD", 14, 9, 0));
      prog.add(cas_enc::m_imm("VLD", 5, 1, 1));
      prog.stop();
      fill(prog, distance - 1);
      prog.one(cas_enc::vvacs(24, 5, 14, 19, 0));

      // Consumers of the three results
      prog.one(cas_enc::vvacs(26, 7, 15, 20, distance % 4));
      fill(prog, distance - 1);
      prog.add(cas_enc::v1("VADD", 28, 26, 27));
      prog.add(cas_enc::r("ADD", 22, 20, 20));
      prog.add(cas_enc::m_imm("SW", 20, 5, 1));
      prog.add(cas_enc::m_imm("VST", 27, 1, 1));
      prog.stop();
      prog.one(cas_enc::vvacs(26, 8, 22, 20, (distance + 1) % 4));
      fill(prog, distance - 1);
      prog.add(cas_enc::v0("VMAC", 28, 26, 27));
      prog.add(cas_enc::v1("VEXTR", 23, 27, 0, 5));
      prog.stop();
    end

    // Steps in group order 0, 2, 1, 3 and 3, 2, 1, 0 between banks v0-v7
    // and v8-v15, so that reads of the implied register follow its write by
    // one to three bundles
    for (int step = 0; step < 6; step++) begin
      int order_a[4] = '{0, 2, 1, 3};
      int order_b[4] = '{3, 2, 1, 0};
      int old_bank = (step % 2) ? 8 : 0;
      int new_bank = (step % 2) ? 0 : 8;
      for (int index = 0; index < 4; index++) begin
        int group = (step < 3) ? order_a[index] : order_b[index];
        prog.one(cas_enc::vvacs(
                 new_bank + 2 * group, old_bank + group, 11 + step % 3, 16 + group, group));
      end
    end

    // Syllables whose vb field is zero, each one bundle after a VVACS that
    // writes v0 and v1, must not stall: their vb field names no source
    fill(prog, 4);
    marks.push_back(prog.here());
    prog.one(cas_enc::csrr(22, cas_pkg::CSR_CYCLE));
    for (int index = 0; index < 9; index++) begin
      prog.one(cas_enc::vvacs(0, 2 + index % 3, 11, 16, index % 4));
      case (index)
        0: prog.one(cas_enc::vvacs(4, 8, 0, 17, 1));
        1: prog.one(cas_enc::v0("VMOV", 20, 5, 0));
        2: prog.one(cas_enc::v1("VABS", 21, 6, 0));
        3: prog.one(cas_enc::v0("VNEG", 22, 7, 0));
        4: prog.one(cas_enc::v1("VBCAST", 23, 12, 0));
        5: prog.one(cas_enc::v0("VSHL", 24, 8, 0, 3));
        6: prog.one(cas_enc::v1("VINS", 25, 13, 0, 2));
        7: prog.one(cas_enc::v1("VEXTR", 18, 9, 0, 4));
        default: prog.one(cas_enc::v0("VRADD", 19, 10, 0));
      endcase
    end
    marks.push_back(prog.here());
    prog.one(cas_enc::csrr(23, cas_pkg::CSR_CYCLE));
    finish(prog);
    run_marked(prog, marks, mark_copy, reached);
    if (reached) check_window("vvacs_hazards, no vb source", mark_copy, marks[0], marks[1], 22, 23);
  endtask

  // --------------------------------------------------------------------------
  // Predicates and tail masks have no effect
  // --------------------------------------------------------------------------
  task automatic vvacs_masks();
    cas_prog prog = frame();
    int counts[4] = '{5, 13, 3, 1};
    random_vectors();
    prime(prog);
    for (int index = 1; index < 4; index++) prog.one(cas_enc::pmov(index, R_ZERO));
    prog.li(20, 32'h0000_0096);
    prog.one(cas_enc::pmov(4, 20));

    // A saturation sets STICKY.VALU first, so a VVACS that cleared it would show
    prog.li(21, 32'h7FFF_7FFF);
    prog.one(cas_enc::v0("VBCAST", 30, 21, 0));
    prog.one(cas_enc::v1("VADDS", 30, 30, 30));
    foreach (counts[index]) begin
      string label = $sformatf("tail_%0d", index);
      prog.add_ref(cas_enc::loopi(0, 1, counts[index], 0), label, FIX_END);
      prog.stop();
      for (int group = 0; group < 4; group++) begin
        prog.add(cas_enc::vvacs(10 + 2 * group, 2 + group, 11 + index, 16 + group, group));
        prog.add(cas_enc::v1("VADD", 20 + group, 2 + group, 3 + group, 0, (group == 0) ? 4 : 0));
        prog.stop();
      end
      prog.label(label);
      prog.one(cas_enc::v0("VMOV", 2, 10, 0));
    end

    // Element loop with its count in a register
    prog.one(cas_enc::u("MOVI", 21, 6));
    prog.add_ref(cas_enc::loopr(0, 1, 21, 0), "tail_register", FIX_END);
    prog.stop();
    prog.one(cas_enc::vvacs(0, 27, 11, 25, 3));
    prog.one(cas_enc::vvacs(28, 24, 25, 31, 1));
    prog.label("tail_register");
    prog.one(cas_enc::csrr(22, cas_pkg::CSR_STICKY));
    prog.one(cas_enc::csrw(R_ZERO, cas_pkg::CSR_STICKY));
    for (int group = 0; group < 4; group++)
      prog.one(cas_enc::vvacs(2 * group, 24 + group, 13, 16 + group, group));
    prog.one(cas_enc::csrr(23, cas_pkg::CSR_STICKY));
    finish(prog);
    env.run_and_compare(prog);
    env.expect_equal("STICKY after the VVACS of the last step", env.model.r[23], 32'd0);
  endtask

  // --------------------------------------------------------------------------
  // Interrupts and faults inside one step
  // --------------------------------------------------------------------------
  // Line 2 stays high and the handler masks its source, so every pattern
  // re-enables it and takes one entry a few bundles after the write. The
  // chain of VVACS after the write starts at a group that moves with the
  // pattern, so the entry meets each group, and every second chain holds a
  // misaligned load between two groups.
  task automatic vvacs_irq();
    cas_prog prog;
    logic [31:0] chain_bundles[$];
    int hits = 0;
    int patterns = 0;
    enable     = '0;
    prio[2]    = 3;
    actions[2] = ACT_MASK;
    random_vectors();
    prog = irq_frame();
    prime(prog);
    prog.li(10, 32'h2002);
    prog.li(1, STORE_AREA);
    for (int start_group = 0; start_group < 8; start_group++) begin
      for (int kind = 0; kind < 2; kind++) begin
        logic [24:0] lines = '0;
        int old_bank = 0;
        int new_bank = 8;
        lines[2] = 1;
        patterns++;
        prog.one(cas_enc::u("MOVI", R_SKIP, 4));
        write_enable(prog, lines);
        for (int index = 0; index < 10; index++) begin
          int group = (start_group + index) % 4;
          if (index > 0 && group == 0) begin
            old_bank = 8 - old_bank;
            new_bank = 8 - new_bank;
          end
          if (kind == 1 && index == 1 + start_group % 3) begin
            prog.one(cas_enc::m_imm("LW", 21, 10, 0));
          end
          chain_bundles.push_back(prog.here());
          prog.add(cas_enc::vvacs(
                   new_bank + 2 * group, old_bank + group, 11 + index % 3, 16 + group, group));
          if (group == 1) prog.add(cas_enc::m_imm("VST", new_bank, 1, 1));
          prog.stop();
        end
        busy_loop(prog, 20, $sformatf("cool_%0d_%0d", start_group, kind));
      end
    end
    start(prog);
    env.set_line(2, 1);
    run_to_end(prog, 200000);
    env.set_line(2, 0);
    foreach (env.sb.irq_log[index]) begin
      foreach (chain_bundles[at]) if (env.sb.irq_log[index].pc == chain_bundles[at]) hits++;
    end
    $display("vvacs_irq: %0d entries, %0d replaced a VVACS", env.sb.irq_log.size(), hits);
    env.expect_equal("entries, one a pattern", env.sb.irq_log.size(), patterns);
    env.checks++;
    if (hits < patterns / 2)
      env.error("vvacs_irq: fewer than half of the entries replaced a VVACS");
    expect_causes('{4});
  endtask

  // --------------------------------------------------------------------------
  // Loads and stores of the VVACS registers in the same bundle
  // --------------------------------------------------------------------------
  task automatic vvacs_ls();
    cas_prog prog = frame();
    random_vectors();
    prime(prog);
    prog.li(1, VECTOR_AREA + 32'd512);
    prog.li(4, VECTOR_AREA + 32'd768);
    prog.li(5, SCALAR_AREA + 32'd64);
    prog.li(6, STORE_AREA);
    prog.li(7, STORE_AREA + 32'd2);

    // Loads of both old registers and of the soft bits beside the VVACS
    prog.add(cas_enc::vvacs(10, 2, 11, 16, 0));
    prog.add(cas_enc::m_imm("VLD", 2, 1, 1));
    prog.add(cas_enc::m_imm("VLD", 6, 4, 1));
    prog.stop();
    prog.add(cas_enc::vvacs(12, 3, 11, 17, 1));
    prog.add(cas_enc::m_imm("LW", 11, 5, 1));
    prog.add(cas_enc::m_imm("VLD", 7, 1, 1));
    prog.stop();
    prog.one(cas_enc::vvacs(14, 2, 11, 18, 2));

    // Stores of the old destination values beside the VVACS
    prog.add(cas_enc::vvacs(10, 4, 12, 16, 3));
    prog.add(cas_enc::m_imm("VST", 10, 6, 1));
    prog.add(cas_enc::m_imm("VST", 11, 1, 1));
    prog.stop();
    prog.add(cas_enc::vvacs(10, 5, 12, 16, 0));
    prog.add(cas_enc::m_imm("SW", 16, 5, 1));
    prog.add(cas_enc::m_imm("SW", 12, 4, 1));
    prog.stop();

    // Soft bits and the lower old register loaded again, read before the load
    prog.add(cas_enc::vvacs(20, 6, 13, 22, 1));
    prog.add(cas_enc::m_imm("LW", 13, 5, 1));
    prog.add(cas_enc::m_imm("VLD", 6, 1, 1));
    prog.stop();

    // Loads into the sources at distances 1 to 5, results stored at 1 and 2
    for (int distance = 1; distance <= 5; distance++) begin
      prog.add(cas_enc::m_imm("VLD", 2 + distance % 2, 1, 1));
      prog.add(cas_enc::m_imm("VLD", 7, 4, 1));
      prog.stop();
      prog.one(cas_enc::m_imm("LW", 14, 5, 1));
      fill(prog, distance - 1);
      prog.one(cas_enc::vvacs(16, 3, 14, 16 + distance, distance % 4));
      if (distance > 2) fill(prog, 1);
      prog.add(cas_enc::m_imm("VST", 16, 6, 1));
      prog.add(cas_enc::m_imm("SW", 16 + distance, 5, 1));
      prog.stop();
      prog.add(cas_enc::m_imm("VST", 17, 1, 1));
      prog.add(cas_enc::m_imm("SH", 16 + distance, 4, 1));
      prog.stop();
    end

    // The kernel pattern: two half-word decision stores in one bundle
    begin
      logic [31:0] words[$];
      for (int index = 0; index < 8; index++) words.push_back(random_soft());
      env.load_data(SOFT_AREA, words);
    end
    kernel_pointers(prog, STORE_AREA + 32'h100);
    prog.one(cas_enc::m_imm("LW", 11, 5, 1));
    for (int step = 0; step < 6; step++) begin
      kernel_step(prog, (step % 2) ? 8 : 0, (step % 2) ? 0 : 8, (step % 2) ? 12 : 11,
                  (step % 2) ? 11 : 12, step == 0);
    end
    finish(prog);
    env.run_and_compare(prog);
  endtask

  // --------------------------------------------------------------------------
  // Illegal forms and write conflicts
  // --------------------------------------------------------------------------
  task automatic vvacs_illegal();
    cas_prog prog = frame();
    int illegal_count = 0;
    logic [31:0] cases[$][$];
    random_vectors();
    prime(prog);
    prog.li(1, 32'h2000);
    prog.li(4, 32'h2100);

    // Forms
    for (int vd = 1; vd < 32; vd += 6) cases.push_back('{cas_enc::vvacs(vd, 2, 11, 16, 1)});
    for (int va = 28; va < 32; va++) cases.push_back('{cas_enc::vvacs(10, va, 11, 16, va % 4)});
    for (int group = 0; group < 4; group++)
      cases.push_back('{cas_enc::vvacs(10, 2, 11, 16, group) | 32'h4});

    // Each destination against a write of each kind
    cases.push_back('{cas_enc::vvacs(10, 2, 11, 16, 1), cas_enc::v1("VMOV", 10, 3, 0)});
    cases.push_back('{cas_enc::vvacs(10, 2, 11, 16, 1), cas_enc::v1("VADD", 11, 3, 4)});
    cases.push_back('{cas_enc::m_imm("VLD", 10, 1, 0), cas_enc::vvacs(10, 2, 11, 16, 2)});
    cases.push_back('{cas_enc::m_imm("LW", 20, 4, 0), cas_enc::m_imm("VLD", 11, 1, 0),
                    cas_enc::vvacs(10, 2, 11, 16, 3)});
    cases.push_back('{cas_enc::vvacs(10, 2, 11, 16, 0), cas_enc::i("ADDI", 16, 12, 1)});
    cases.push_back('{cas_enc::vvacs(10, 2, 11, 17, 0), cas_enc::m_imm("LW", 17, 1, 0)});
    cases.push_back('{cas_enc::vvacs(10, 2, 11, 18, 0), cas_enc::m_imm("LD", 18, 1, 0)});
    cases.push_back('{cas_enc::vvacs(10, 2, 11, 19, 0), cas_enc::m_imm("LD", 18, 1, 0)});
    cases.push_back('{cas_enc::vvacs(10, 2, 11, 20, 0), cas_enc::m_imm("SW", 12, 20, 0)});
    cases.push_back('{cas_enc::vvacs(10, 2, 11, 21, 0), cas_enc::v1("VEXTR", 21, 3, 0, 2)});
    cases.push_back('{cas_enc::vvacs(10, 2, 11, 22, 0), cas_enc::v1("VRADD", 22, 3, 0)});
    cases.push_back('{cas_enc::j("CALL", 2), cas_enc::vvacs(10, 2, 11, 31, 0)});
    cases.push_back('{cas_enc::vvacs(10, 2, 11, 16, 0), cas_enc::v1("VMOV", 12, 3, 0),
                    cas_enc::i("ADDI", 16, 12, 1)});
    foreach (cases[index]) begin
      illegal_case(prog, cases[index]);
      illegal_count++;
    end

    // Neighbours that are legal
    prog.add(cas_enc::vvacs(10, 27, 11, 16, 3));
    prog.add(cas_enc::v1("VMOV", 12, 10, 0));
    prog.add(cas_enc::i("ADDI", 17, 16, 1));
    prog.add(cas_enc::m_imm("LD", 14, 1, 0));
    prog.add(cas_enc::m_imm("VLD", 9, 4, 0));
    prog.stop();
    prog.add(cas_enc::vvacs(30, 0, 11, 31, 0));
    prog.add(cas_enc::v1("VMOV", 0, 30, 0));
    prog.add(cas_enc::i("ADDI", 11, 31, 1));
    prog.stop();
    finish(prog);
    env.run_and_compare(prog);
    env.expect_equal("ILLEGAL traps", env.sb.cause_count.exists(int'(cas_pkg::CAUSE_ILLEGAL)
                     ) ? env.sb.cause_count[int'(cas_pkg::CAUSE_ILLEGAL)] : 0, illegal_count);
  endtask

  // --------------------------------------------------------------------------
  // Cycle windows
  // --------------------------------------------------------------------------
  // A window runs from a CYCLE read into start_reg to one into stop_reg, and
  // it must take one cycle a bundle.
  task automatic run_marked(cas_prog prog, logic [31:0] marks[$],
                            output int mark_copy[logic [31:0]][$], output bit reached);
    foreach (marks[index]) env.sb.mark(marks[index]);
    env.load_program(prog);
    env.run(prog, 200000, reached);
    if (!reached) return;
    mark_copy = env.sb.mark_index;
    env.compare_state();
  endtask

  function void check_window(string what, int mark_copy[logic [31:0]][$], logic [31:0] start,
                             logic [31:0] stop, int start_reg, int stop_reg);
    longint cycles;
    longint bundles;
    env.checks++;
    if (!mark_copy.exists(start) || !mark_copy.exists(stop) || mark_copy[start].size() != 1 ||
        mark_copy[stop].size() != 1) begin
      env.error($sformatf("%s: CYCLE reads not seen once each", what));
      return;
    end
    cycles  = longint'(env.model.r[stop_reg]) - longint'(env.model.r[start_reg]);
    bundles = mark_copy[stop][0] - mark_copy[start][0];
    $display("%s: %0d bundles in %0d cycles", what, bundles, cycles);
    if (cycles != bundles)
      env.error($sformatf("%s: %0d cycles for %0d bundles, target no stall", what, cycles, bundles));
  endfunction

  // --------------------------------------------------------------------------
  // Kernel schedule without a stall
  // --------------------------------------------------------------------------
  // Eight steps of the schedule of the ISA between banks v2-v9 and v10-v17.
  // The soft bits sit in r11 while v10 and v11 are the new bank's first pair,
  // and in r3 while v2 and v3 are, so a decode that took the vb field for a
  // vector source would stall on the VVACS one bundle before.
  task automatic vvacs_timing();
    cas_prog prog = frame();
    logic [31:0] marks[$];
    logic [31:0] words[$];
    int mark_copy[logic [31:0]][$];
    bit reached;
    random_vectors();
    for (int index = 0; index < 12; index++) words.push_back(random_soft());
    env.load_data(SOFT_AREA, words);
    prime(prog);
    kernel_pointers(prog, DECISION_AREA);
    prog.one(cas_enc::m_imm("LW", 11, 5, 1));
    fill(prog, 4);
    marks.push_back(prog.here());
    prog.one(cas_enc::csrr(20, cas_pkg::CSR_CYCLE));
    for (int step = 0; step < 8; step++) begin
      bit even = (step % 2 == 0);
      kernel_step(prog, even ? 2 : 10, even ? 10 : 2, even ? 11 : 3, even ? 3 : 11, step == 0);
    end
    marks.push_back(prog.here());
    prog.one(cas_enc::csrr(21, cas_pkg::CSR_CYCLE));
    finish(prog);
    run_marked(prog, marks, mark_copy, reached);
    if (reached) check_window("vvacs_timing", mark_copy, marks[0], marks[1], 20, 21);
  endtask

  // --------------------------------------------------------------------------
  // Random programs rich in VVACS
  // --------------------------------------------------------------------------
  task automatic vvacs_random();
    gen.viterbi_share = 20;
    random_program(400);
  endtask

  task automatic vvacs_random_irq();
    gen.viterbi_share = 15;
    random_irq(400);
  endtask

  // --------------------------------------------------------------------------
  // Same-bundle stores at the DTCM arbiter
  // --------------------------------------------------------------------------
  function logic [7:0] access_lanes(access_t access);
    return 8'(((1 << access.size) - 1) << access.addr[2:0]);
  endfunction

  function logic [63:0] access_data(access_t access, logic [63:0] data);
    for (int index = 0; index < access.size; index++)
      data[8*(int'(access.addr[2:0])+index)+:8] = access.value[8*index+:8];
    return data;
  endfunction

  function bit in_merge_area(logic [31:0] addr);
    return addr >= MERGE_AREA && addr < MERGE_END;
  endfunction

  // Expected requests of one bundle. LS0 and LS1 on one bank word with a
  // store among them make one request on LS0, with LS1's bytes over LS0's.
  // Only requests inside the merge area are kept.
  function void expect_bundle(string name, access_t slot0, access_t slot1, bit data_known,
                              bit model_data = 0);
    merge_req_t requests[$];
    merge_req_t request;
    access_t slots[2] = '{slot0, slot1};
    int count = 0;
    if (slot0.addr[31:3] == slot1.addr[31:3] && (slot0.store || slot1.store)) begin
      request = '{port: 0, addr: {slot0.addr[31:3], 3'b000}, be: 0, data: 0,
                  store_only: slot0.store && slot1.store, data_known: data_known,
                  model_data: model_data};
      foreach (slots[port]) begin
        if (slots[port].store) begin
          request.be |= access_lanes(slots[port]);
          request.data = access_data(slots[port], request.data);
        end
      end
      requests.push_back(request);
      merge_merged++;
    end else begin
      foreach (slots[port]) begin
        request = '{port: port, addr: {slots[port].addr[31:3], 3'b000}, be: 0, data: 0,
                    store_only: slots[port].store, data_known: data_known,
                    model_data: model_data};
        if (slots[port].store) begin
          request.be   = access_lanes(slots[port]);
          request.data = access_data(slots[port], 64'd0);
        end
        requests.push_back(request);
      end
    end

    foreach (requests[index]) begin
      if (in_merge_area(requests[index].addr)) begin
        merge_expect.push_back(requests[index]);
        count++;
      end
    end
    if (count > 0) begin
      merge_names.push_back(name);
      merge_counts.push_back(count);
    end
  endfunction

  function access_t pick_access(string name, bit store, int size, logic [31:0] addr);
    access_t access;
    access.name  = name;
    access.store = store;
    access.size  = size;
    access.addr  = addr;
    access.value = gen.next();
    return access;
  endfunction

  // Addresses of one case. A bank word is picked in the first kilobyte of
  // the merge area.
  function void pick_pair(pair_e kind, output access_t slot0, output access_t slot1);
    logic [31:0] word = MERGE_AREA + 32'(8 * gen.range(0, 127));
    logic [31:0] half = word + 32'(4 * gen.range(0, 1));
    logic [31:0] other;
    int bank = int'(word[5:3]);
    int row = int'((word - MERGE_AREA) >> 6);
    case (kind)
      PAIR_LOW_HIGH: begin
        slot0 = pick_access("SH", 1, 2, half);
        slot1 = pick_access("SH", 1, 2, half + 32'd2);
      end
      PAIR_HIGH_LOW: begin
        slot0 = pick_access("SH", 1, 2, half + 32'd2);
        slot1 = pick_access("SH", 1, 2, half);
      end
      PAIR_SAME_HALF: begin
        other = word + 32'(2 * gen.range(0, 3));
        slot0 = pick_access("SH", 1, 2, other);
        slot1 = pick_access("SH", 1, 2, other);
      end
      PAIR_BANK_WORD: begin
        slot0 = pick_access("SH", 1, 2, word + 32'(2 * gen.range(0, 1)));
        slot1 = pick_access("SH", 1, 2, word + 32'd4 + 32'(2 * gen.range(0, 1)));
      end
      PAIR_OTHER_BANK: begin
        other = MERGE_AREA + 32'(64 * gen.range(0, 15)) + 32'(8 * ((bank + gen.range(1, 7)) % 8));
        slot0 = pick_access("SH", 1, 2, word + 32'(2 * gen.range(0, 3)));
        slot1 = pick_access("SH", 1, 2, other + 32'(2 * gen.range(0, 3)));
      end
      PAIR_OTHER_ROW: begin
        other = MERGE_AREA + 32'(64 * ((row + gen.range(1, 15)) % 16)) + 32'(8 * bank);
        slot0 = pick_access("SH", 1, 2, word + 32'(2 * gen.range(0, 3)));
        slot1 = pick_access("SH", 1, 2, other + 32'(2 * gen.range(0, 3)));
      end
      PAIR_BYTE_HALF: begin
        slot0 = pick_access("SB", 1, 1, half + 32'(gen.range(0, 3)));
        slot1 = pick_access("SH", 1, 2, half + 32'(2 * gen.range(0, 1)));
      end
      PAIR_WORD_HALF: begin
        slot0 = pick_access("SW", 1, 4, half);
        slot1 = pick_access("SH", 1, 2, half + 32'(2 * gen.range(0, 1)));
      end
      PAIR_LOAD_STORE: begin
        slot0 = pick_access("LH", 0, 2, half + 32'(2 * gen.range(0, 1)));
        slot1 = pick_access("SH", 1, 2, half + 32'(2 * gen.range(0, 1)));
      end
      default: begin
        slot0 = pick_access("SH", 1, 2, half + 32'(2 * gen.range(0, 1)));
        slot1 = pick_access("LW", 0, 4, half);
      end
    endcase

    // Mixed sizes also in the other slot order
    if ((kind == PAIR_BYTE_HALF || kind == PAIR_WORD_HALF || kind == PAIR_BANK_WORD) &&
        gen.chance(50)) begin
      access_t swap = slot0;
      slot0 = slot1;
      slot1 = swap;
    end
  endfunction

  function pair_e pick_kind();
    int draw = gen.range(0, 99);
    if (draw < 25) return PAIR_LOW_HIGH;
    if (draw < 50) return PAIR_HIGH_LOW;
    return pair_e'(gen.range(int'(PAIR_SAME_HALF), int'(PAIR_STORE_LOAD)));
  endfunction

  // A store and a load outside the merge area, on r17 and r18
  function void neighbour_bundle(cas_prog prog);
    prog.add(cas_enc::i("ADDI", 19, 19, 1));
    prog.add(cas_enc::m_imm("SW", 19, 17, 1));
    prog.add(cas_enc::m_imm("LW", 20, 18, 1));
    prog.stop();
  endfunction

  // Four cases a batch. Case k uses r(1+4k) and r(2+4k) as the bases of LS0
  // and LS1 and r(3+4k) and r(4+4k) as their data or load destinations.
  function void merge_pairs(cas_prog prog, string run_name, int cases, bit neighbours);
    int imm[4] = '{0, 1, -1, 2};
    for (int first = 0; first < cases; first += 4) begin
      access_t slot0[4];
      access_t slot1[4];
      pair_e kinds[4];
      for (int k = 0; k < 4; k++) begin
        kinds[k] = pick_kind();
        pick_pair(kinds[k], slot0[k], slot1[k]);
        prog.li(1 + 4 * k, slot0[k].addr);
        prog.li(2 + 4 * k, slot1[k].addr);
        if (slot0[k].store) prog.li(3 + 4 * k, slot0[k].value);
        if (slot1[k].store) prog.li(4 + 4 * k, slot1[k].value);
      end

      for (int k = 0; k < 4; k++) begin
        if (neighbours && gen.chance(50)) neighbour_bundle(prog);
        if (gen.chance(30)) prog.add(cas_enc::i("ADDI", 21, 21, 1));
        prog.add(cas_enc::m_imm(slot0[k].name, 3 + 4 * k, 1 + 4 * k, imm[gen.range(0, 3)]));
        prog.add(cas_enc::m_imm(slot1[k].name, 4 + 4 * k, 2 + 4 * k, imm[gen.range(0, 3)]));
        prog.stop();
        expect_bundle($sformatf("%s case %0d (%s, %s %08h in LS0, %s %08h in LS1)", run_name,
                                first + k, kinds[k].name(), slot0[k].name, slot0[k].addr,
                                slot1[k].name, slot1[k].addr), slot0[k], slot1[k], 1);
      end
      if (neighbours && gen.chance(50)) neighbour_bundle(prog);
    end
  endfunction

  // Decision stores of kernel_step. Bundle 1 stores groups 2 and 3 of the
  // step before and bundle 3 groups 0 and 1, each pair the halves of a word.
  function void merge_kernel(cas_prog prog, string run_name);
    int stores = 2 * MERGE_STEPS - 1;
    kernel_pointers(prog, MERGE_DECISIONS);
    prog.one(cas_enc::m_imm("LW", 11, 5, 1));
    for (int step = 0; step < MERGE_STEPS; step++) begin
      kernel_step(prog, (step % 2) ? 8 : 0, (step % 2) ? 0 : 8, (step % 2) ? 12 : 11,
                  (step % 2) ? 11 : 12, step == 0);
    end
    for (int index = 0; index < stores; index++) begin
      logic [31:0] addr = MERGE_DECISIONS + 32'(4 * index);
      expect_bundle($sformatf("%s kernel decision store %0d (SH %08h in LS0, SH %08h in LS1)",
                              run_name, index, addr, addr + 32'd2),
                    pick_access("SH", 1, 2, addr), pick_access("SH", 1, 2, addr + 32'd2), 0, 1);
    end
  endfunction

  function string describe(cas_ls_bank_t seen[$]);
    string text = "";
    foreach (seen[index])
      text = {text, $sformatf(" [LS%0d %08h rd %0b be %02h data %016h]", seen[index].port,
                              seen[index].addr, seen[index].rd, seen[index].be,
                              seen[index].wdata)};
    return text == "" ? " none" : text;
  endfunction

  // The LS grants of the merge area, one window a bundle, against the
  // expected requests in program order
  function void check_merge(string run_name, bit loaded);
    cas_arb_record record = cas_arb_record::get();
    cas_ls_bank_t seen[$];
    int next = 0;
    int first = 0;
    int windows = 0;
    int waited = 0;
    foreach (record.ls_log[index]) begin
      if (in_merge_area(record.ls_log[index].addr)) begin
        seen.push_back(record.ls_log[index]);
        if (record.ls_log[index].wait_cycles > 0) waited++;
      end
    end

    foreach (merge_counts[bundle]) begin
      cas_ls_bank_t window[$];
      if (next < seen.size()) begin
        longint entry = seen[next].bundle;
        while (next < seen.size() && seen[next].bundle == entry) window.push_back(seen[next++]);
        windows++;
      end
      if (window.size() == 2 && window[0].port > window[1].port) begin
        cas_ls_bank_t later = window[0];
        window[0] = window[1];
        window[1] = later;
      end

      env.checks++;
      if (window.size() != merge_counts[bundle]) begin
        env.error($sformatf("%s: %0d requests, expected %0d:%s", merge_names[bundle],
                            window.size(), merge_counts[bundle], describe(window)));
      end else begin
        foreach (window[index]) begin
          merge_req_t want = merge_expect[first+index];
          logic [63:0] data = want.data;
          bit bad = 0;
          if (want.model_data) begin
            data = {env.model.get_dtcm_word(want.addr + 32'd4), env.model.get_dtcm_word(want.addr)};
          end
          bad |= window[index].port != want.port || window[index].addr != want.addr;
          if (want.store_only) bad |= window[index].rd !== 1'b0 || window[index].be !== want.be;
          if (want.store_only && (want.data_known || want.model_data)) begin
            for (int lane = 0; lane < 8; lane++)
              if (want.be[lane]) bad |= window[index].wdata[8*lane+:8] !== data[8*lane+:8];
          end
          if (bad) begin
            cas_ls_bank_t one[$];
            one.push_back(window[index]);
            env.error($sformatf("%s: request %0d is%s, expected LS%0d %08h be %02h data %016h",
                                merge_names[bundle], index, describe(one), want.port, want.addr,
                                want.be, data));
          end
        end
      end
      first += merge_counts[bundle];
    end

    env.checks++;
    if (next != seen.size()) begin
      cas_ls_bank_t rest[$];
      for (int index = next; index < seen.size(); index++) rest.push_back(seen[index]);
      env.error($sformatf("%s: %0d LS requests in the merge area after the last bundle:%s",
                          run_name, rest.size(), describe(rest)));
    end
    $display("%s: %0d bundles, %0d merged, %0d LS requests in %0d windows, %0d of them waited",
             run_name, merge_counts.size(), merge_merged, seen.size(), windows, waited);

    env.checks++;
    if (loaded && waited == 0)
      env.error($sformatf("%s: no request in the merge area waited", run_name));
  endfunction

  task automatic merge_run(string run_name, bit loaded);
    cas_prog prog = frame();
    cas_arb_record record = cas_arb_record::get();
    bit reached;
    merge_expect.delete();
    merge_names.delete();
    merge_counts.delete();
    merge_merged = 0;

    prime(prog);
    prog.li(17, NEIGHBOUR_AREA);
    prog.li(18, NEIGHBOUR_AREA + 32'h200);
    merge_pairs(prog, {run_name, " alone"}, MERGE_CASES / 2, 0);
    merge_pairs(prog, {run_name, " with neighbours"}, MERGE_CASES / 2, 1);
    merge_kernel(prog, run_name);
    finish(prog);

    record.ls_log.delete();
    record.ls_logging = 1;
    if (loaded) begin
      run_under_load(prog, HOST_AREA, 64, 0, 400000, reached);
    end else begin
      env.load_program(prog);
      env.run(prog, 400000, reached);
    end
    record.ls_logging = 0;
    if (!reached) return;
    env.sb.drain();
    check_merge(run_name, loaded);
    if (loaded) judge_waits(run_name, 0);
    env.compare_state();
  endtask

  task automatic store_merge();
    logic [31:0] words[$];
    random_vectors();
    for (int index = 0; index < MERGE_STEPS + 4; index++) words.push_back(random_soft());
    env.load_data(SOFT_AREA, words);
    merge_run("quiet", 0);
    merge_run("host load", 1);
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "vvacs_steps": vvacs_steps();
      "vvacs_hazards": vvacs_hazards();
      "vvacs_masks": vvacs_masks();
      "vvacs_irq": vvacs_irq();
      "vvacs_ls": vvacs_ls();
      "vvacs_illegal": vvacs_illegal();
      "vvacs_timing": vvacs_timing();
      "store_merge": store_merge();
      "vvacs_random": vvacs_random();
      "vvacs_random_irq": vvacs_random_irq();
      default: super.run_test(name, known);
    endcase
  endtask
endclass

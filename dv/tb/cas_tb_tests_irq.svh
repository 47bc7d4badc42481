// ============================================================================
// cas_tb_tests_irq.svh : Interrupt controller scenarios
// ============================================================================
class cas_irq_tests extends cas_dma_tests;
  localparam logic [31:0] IRQ = cas_pkg::CTRL_BASE + 32'h6000;
  localparam int SOURCES = cas_pkg::IRQ_SOURCES;
  localparam int DONE_BASE = cas_pkg::IRQ_DMA_DONE;
  localparam int ERR_BASE = cas_pkg::IRQ_DMA_ERR;
  localparam int DOORBELL = cas_pkg::IRQ_DOORBELL;
  localparam int ACT_CLEAR = cas_gen::ACT_CLEAR;
  localparam int ACT_MASK = cas_gen::ACT_MASK;
  localparam int ACT_NEST = cas_gen::ACT_NEST;
  localparam int LATENCY_TARGET = 8;
  localparam int STEP_CYCLES = 20000;

  logic [31:0] actions [SOURCES];
  int          prio    [SOURCES];
  logic [25:0] enable;

  function new(cas_env env, int seed);
    super.new(env, seed);
    defaults();
  endfunction

  function void defaults();
    foreach (actions[source]) actions[source] = ACT_CLEAR | ACT_MASK;
    foreach (prio[source]) prio[source] = 1;
    enable = '0;
  endfunction

  // --------------------------------------------------------------------------
  // Program frame
  // --------------------------------------------------------------------------
  function void prio_words(output logic [31:0] words[4]);
    foreach (words[index]) words[index] = '0;
    foreach (prio[source]) words[source/8][4*(source%8)+:4] = 4'(prio[source]);
  endfunction

  // Stack, vector, the controller set-up and IE as asked
  function cas_prog irq_frame(bit ie = 1);
    cas_prog prog = new();
    logic [31:0] words[4];
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();
    cas_gen::irq_handler(prog);
    prog.label("start");
    cas_gen::stack_init(prog);
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(R_SCRATCH, prog.addr_of("handler"));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prio_words(words);
    cas_gen::irq_config(prog, enable, words);
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    if (ie) set_ie(prog, 1);
    return prog;
  endfunction

  function void set_ie(cas_prog prog, bit value);
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_STATUS));
    prog.one(cas_enc::u("MOVI", R_SCRATCH, int'(value)));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
  endfunction

  function void write_enable(cas_prog prog, logic [25:0] value);
    prog.li(R_ADDR, IRQ + 32'(cas_pkg::IRQ_ENABLE));
    prog.li(R_SCRATCH, {6'd0, value});
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
  endfunction

  // A self-jump beside a vector add, so that the spin commits every bundle
  function void spin(cas_prog prog, string label);
    prog.label(label);
    prog.add_ref(cas_enc::j("J", 0), label, FIX_J);
    prog.add(cas_enc::v0("VADD", 20, 20, 21));
    prog.stop();
  endfunction

  // A plain loop of scalar bundles, free of holds
  function void busy_loop(cas_prog prog, int count, string label);
    prog.add_ref(cas_enc::loopi(0, 0, count, 0), label, FIX_END);
    prog.stop();
    for (int index = 0; index < 4; index++) prog.one(cas_enc::i("ADDI", 20 + index, 20 + index, 1));
    prog.label(label);
  endfunction

  task automatic load_actions();
    logic [31:0] words[$];
    foreach (actions[source]) words.push_back(actions[source]);
    env.load_data(cas_gen::IRQ_ACTIONS, words);
  endtask

  task automatic start(cas_prog prog);
    finish(prog);
    env.irq_used = 1;
    load_actions();
    env.load_program(prog);
    env.begin_run(prog);
  endtask

  // Halts the core, wherever it is, and compares the whole state
  task automatic halt_and_compare(string name);
    longint start_cycle = env.ctl.cycle;
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd1);
    while (!env.ctl.halted && env.ctl.cycle - start_cycle < 2000) @(negedge env.ctl.clk);
    repeat (8) @(negedge env.ctl.clk);
    env.sb.armed = 0;
    env.expect_equal($sformatf("%s: halted after DBG_CTRL.HALT", name), env.ctl.halted, 1'b1);
    env.compare_state();
  endtask

  // Runs to the end label and compares
  task automatic run_to_end(cas_prog prog, int max_cycles);
    bit left_halt;
    bit reached;
    env.wait_stop(max_cycles, left_halt);
    env.end_run(prog, max_cycles, left_halt, reached);
    if (reached) env.compare_state();
  endtask

  // --------------------------------------------------------------------------
  // Waiting on the trace
  // --------------------------------------------------------------------------
  function int entries_of(int source);
    int count = 0;
    foreach (env.sb.irq_log[index]) if (env.sb.irq_log[index].source == source) count++;
    return count;
  endfunction

  function int last_entry_of(int source);
    for (int index = env.sb.irq_log.size() - 1; index >= 0; index--)
    if (env.sb.irq_log[index].source == source) return index;
    return -1;
  endfunction

  // Waits until the source has been entered count times in all
  task automatic wait_entry(string name, int source, int count, int max_cycles, output bit seen);
    longint start_cycle = env.ctl.cycle;
    seen = 0;
    while (env.ctl.cycle - start_cycle < max_cycles) begin
      @(negedge env.ctl.clk);
      if (entries_of(source) >= count) begin
        seen = 1;
        break;
      end
    end
    env.checks++;
    if (!seen)
      env.error($sformatf(
                "%s: source %0d not entered %0d times within %0d cycles (level %0d, IE %0d)",
                name,
                source,
                count,
                max_cycles,
                env.model.irq_level,
                env.model.ie
                ));
  endtask

  task automatic wait_pc(string name, logic [31:0] addr, int max_cycles, output bit seen);
    longint start_cycle = env.ctl.cycle;
    seen = 0;
    while (env.ctl.cycle - start_cycle < max_cycles) begin
      @(negedge env.ctl.clk);
      if (env.model.pc == addr) begin
        seen = 1;
        break;
      end
    end
    env.checks++;
    if (!seen) env.error($sformatf("%s: the model never reached %08h", name, addr));
  endtask

  task automatic wait_waiting(string name, int max_cycles, output bit seen);
    longint start_cycle = env.ctl.cycle;
    seen = 0;
    while (env.ctl.cycle - start_cycle < max_cycles) begin
      @(negedge env.ctl.clk);
      if (env.model.waiting) begin
        seen = 1;
        break;
      end
    end
    env.checks++;
    if (!seen) env.error($sformatf("%s: no WFI committed within %0d cycles", name, max_cycles));
  endtask

  task automatic cycles(int count);
    repeat (count) @(negedge env.ctl.clk);
  endtask

  // --------------------------------------------------------------------------
  // Internal events
  // --------------------------------------------------------------------------
  // The ECC source: the host stores a word in an area that the program leaves
  // alone with one bit flipped by the injection and reads it back with the
  // check on. The corrected read sets ECC_STATUS at a cycle the bench does
  // not see, so the source is armed until the read has returned.
  localparam logic [31:0] ECC_WORD = 32'h0000_D000;

  task automatic ecc_source();
    logic [31:0] word = gen.next();
    logic [31:0] value;
    logic [ 1:0] resp;
    logic [38:0] flips = one_flip();
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);
    arm(cas_pkg::REQ_HOST, flips);
    env.host.write32(ECC_WORD, word, resp);
    env.expect_equal("write of the flipped word", resp, 2'b00);
    env.sb.arm(cas_pkg::IRQ_ECC);
    env.host.read32(ECC_WORD, value, resp);
    env.model.irq_ecc = 1'b1;
    env.sb.disarm(cas_pkg::IRQ_ECC, 0);
    env.expect_equal("corrected read of the flipped word", {resp, value}, {2'b00, word});
  endtask

  task automatic ecc_source_clear();
    env.sb.arm(cas_pkg::IRQ_ECC);
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    env.model.irq_ecc = 1'b0;
    env.sb.disarm(cas_pkg::IRQ_ECC, 0);
  endtask

  task automatic host_doorbell();
    env.sb.arm(DOORBELL);
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_DOORBELL_C), 32'd1);
    env.sb.disarm(DOORBELL, 1);
  endtask

  // One descriptor from the DTCM to system memory with its IRQ bit set
  task automatic dma_done_start(int channel);
    desc_t desc;
    logic [31:0] first = DESC_AREA + 32'(32'h100 * channel);
    desc.dir        = 0;
    desc.src        = DMA_AREA + 32'(32'h400 * channel);
    desc.dst        = SYSTEM_AREA + 32'h3_0000 + 32'(32'h1000 * channel);
    desc.row_len    = 32'(8 * gen.range(1, 8));
    desc.row_count  = 32'(gen.range(1, 3));
    desc.src_stride = 64;
    desc.dst_stride = 64;
    desc.irq        = 1;
    desc.last       = 1;
    desc.next       = 0;
    env.dma_used    = 1;
    fill_source(desc);
    write_desc(first, desc);
    setup_channel(channel, first, 1, 0);
    env.sb.arm(DONE_BASE + channel);
    start_channel(channel);
  endtask

  // A long transfer from slow system memory, aborted once it runs
  task automatic dma_error_start(int channel);
    desc_t desc;
    logic [31:0] first = DESC_AREA + 32'(32'h100 * channel) + 32'h80;
    desc.dir        = 1;
    desc.src        = SYSTEM_AREA + 32'h6_0000 + 32'(32'h1_0000 * channel);
    desc.dst        = DMA_AREA + 32'(32'h400 * channel);
    desc.row_len    = 64;
    desc.row_count  = 16;
    desc.src_stride = 256;
    desc.dst_stride = 0;
    desc.irq        = 0;
    desc.last       = 0;
    desc.next       = first;
    env.dma_used    = 1;
    write_desc(first, desc);
    setup_channel(channel, first, 1, 0);
    start_channel(channel);
    cycles(40);
    env.sb.arm(ERR_BASE + channel);
    env.host.poke(chan_reg(channel, DMA_CTRL), 32'd2);
  endtask

  // Waits for the channel to stop and hands the event to the scoreboard
  task automatic dma_settle(int channel, bit error);
    logic [31:0] status;
    wait_channel(channel, 50000, status);
    if (error) begin
      env.expect_equal($sformatf("channel %0d STATUS after ABORT", channel), status, {
                       20'd0, 4'(CAUSE_ABORT), 8'h04});
      env.sb.disarm(ERR_BASE + channel, status[2]);
    end else begin
      env.expect_equal($sformatf("channel %0d STATUS", channel), status, 32'h2);
      env.sb.disarm(DONE_BASE + channel, status[1]);
    end
  endtask

  // --------------------------------------------------------------------------
  // Every source end to end
  // --------------------------------------------------------------------------
  task automatic irq_sources();
    cas_prog prog;
    bit seen;
    enable = '1;
    foreach (prio[source]) prio[source] = 1 + source % 15;
    foreach (actions[source]) actions[source] = ACT_CLEAR | (gen.range(0, 8) << 16);
    // The ECC source stays pending until ECC_STATUS is cleared, so its handler masks it
    actions[cas_pkg::IRQ_ECC] = ACT_MASK | (gen.range(0, 8) << 16);
    prog = irq_frame();
    spin(prog, "spin");
    edge_data();
    start(prog);

    // External lines, dropped once the handler runs
    for (int line = 0; line < 16; line++) begin
      cycles(gen.range(5, 60));
      env.set_line(line, 1);
      wait_entry("irq_sources", line, 1, STEP_CYCLES, seen);
      cycles(gen.range(1, 10));
      env.set_line(line, 0);
    end

    // DMA completion and error of every channel, then the doorbell
    for (int channel = 0; channel < CHANNELS; channel++) begin
      dma_done_start(channel);
      dma_settle(channel, 0);
      wait_entry("irq_sources", DONE_BASE + channel, 1, STEP_CYCLES, seen);
    end
    env.sysmem.latency_min = 30;
    env.sysmem.latency_max = 60;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      dma_error_start(channel);
      dma_settle(channel, 1);
      wait_entry("irq_sources", ERR_BASE + channel, 1, STEP_CYCLES, seen);
    end
    host_doorbell();
    wait_entry("irq_sources", DOORBELL, 1, STEP_CYCLES, seen);
    cycles(300);
    ecc_source();
    wait_entry("irq_sources", cas_pkg::IRQ_ECC, 1, STEP_CYCLES, seen);
    cycles(300);
    ecc_source_clear();
    cycles(100);

    for (int source = 0; source < SOURCES; source++) begin
      env.expect_equal($sformatf("entries of source %0d", source), entries_of(source), 1);
    end
    halt_and_compare("irq_sources");
  endtask

  // --------------------------------------------------------------------------
  // Priority order and ties
  // --------------------------------------------------------------------------
  // Five sources become pending while IE is clear, and a core-written doorbell
  // joins them. Expected order: priority first, then the lower number.
  task automatic irq_priority();
    int pending[$] = '{2, 7, 9, 4, 11, 14, DOORBELL};
    int expected[$];
    int seen_order[$];
    cas_prog prog;
    bit seen;
    enable = '0;
    foreach (pending[index]) enable[pending[index]] = 1;
    enable[11] = 0;
    prio[2]        = 5;
    prio[7]        = 5;
    prio[9]        = 12;
    prio[4]        = 0;
    prio[11]       = 13;
    prio[14]       = 12;
    prio[DOORBELL] = 5;
    foreach (actions[source]) actions[source] = ACT_CLEAR | ACT_MASK;
    prog = irq_frame(0);
    busy_loop(prog, 600, "settle");
    prog.li(R_ADDR, env.SYS + 32'(cas_pkg::SYS_DOORBELL_C));
    prog.one(cas_enc::u("MOVI", R_SCRATCH, 1));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    set_ie(prog, 1);
    busy_loop(prog, 300, "drain");
    edge_data();
    start(prog);
    foreach (pending[index]) if (pending[index] < 16) env.set_line(pending[index], 1);

    // Expected from the test's own table
    foreach (pending[index]) begin
      int source = pending[index];
      if (enable[source] && prio[source] > 0) expected.push_back(source);
    end
    for (int pass = 0; pass < expected.size(); pass++) begin
      for (int index = 0; index + 1 < expected.size(); index++) begin
        int here = expected[index];
        int next = expected[index+1];
        if (prio[next] > prio[here] || (prio[next] == prio[here] && next < here)) begin
          expected[index]   = next;
          expected[index+1] = here;
        end
      end
    end
    run_to_end(prog, 100000);
    foreach (env.sb.irq_log[index]) seen_order.push_back(env.sb.irq_log[index].source);
    $display("irq_priority: expected order %p, taken %p", expected, seen_order);
    env.expect_equal("number of entries", seen_order.size(), expected.size());
    foreach (expected[index]) begin
      if (index < seen_order.size())
        env.expect_equal($sformatf("entry %0d", index), seen_order[index], expected[index]);
    end
    env.set_lines('0);
  endtask

  // --------------------------------------------------------------------------
  // Three-deep preemption, equal priority waits
  // --------------------------------------------------------------------------
  task automatic irq_nesting();
    int lines[4] = '{0, 1, 2, 3};
    int levels[4] = '{3, 6, 9, 6};
    int depth_of[4] = '{1, 2, 3, 2};
    cas_prog prog;
    bit seen;
    enable = '0;
    foreach (lines[index]) begin
      enable[lines[index]]  = 1;
      prio[lines[index]]    = levels[index];
      actions[lines[index]] = ACT_MASK | ACT_NEST | (32'(300 + 50 * index) << 16);
    end
    prog = irq_frame();
    spin(prog, "spin");
    edge_data();
    start(prog);

    for (int index = 0; index < 3; index++) begin
      env.set_line(lines[index], 1);
      wait_entry("irq_nesting", lines[index], 1, STEP_CYCLES, seen);
      env.set_line(lines[index], 0);
      cycles(60);
    end

    // Priority 6 under level 9, then under its equal
    env.set_line(lines[3], 1);
    wait_entry("irq_nesting", lines[3], 1, STEP_CYCLES, seen);
    env.set_line(lines[3], 0);
    begin
      longint start_cycle = env.ctl.cycle;
      while ((env.model.irq_level != 0 || env.model.irq_stack.size() != 0) &&
             env.ctl.cycle - start_cycle < STEP_CYCLES)
      @(negedge env.ctl.clk);
    end

    foreach (lines[index]) begin
      int at = last_entry_of(lines[index]);
      env.checks++;
      if (at < 0) begin
        env.error($sformatf("irq_nesting: line %0d never taken", lines[index]));
        continue;
      end
      env.expect_equal($sformatf("depth at the entry of line %0d", lines[index]),
                       env.sb.irq_log[at].depth, depth_of[index]);
    end
    begin
      int at = last_entry_of(lines[3]);
      if (at >= 0)
        env.expect_equal("level under the equal-priority entry", env.sb.irq_log[at].level_before,
                         levels[0]);
    end
    env.expect_equal("level after all returns", env.model.irq_level, 0);
    halt_and_compare("irq_nesting");
  endtask

  // --------------------------------------------------------------------------
  // A line that drops before it is taken, a line held through RETT
  // --------------------------------------------------------------------------
  task automatic irq_lines();
    cas_prog prog;
    bit seen;
    enable      = '0;
    enable[5]   = 1;
    enable[6]   = 1;
    enable[8]   = 1;
    enable[9]   = 1;
    prio[5]     = 4;
    prio[6]     = 10;
    prio[8]     = 7;
    prio[9]     = 2;
    actions[5]  = ACT_MASK;
    actions[6]  = ACT_MASK | (32'd400 << 16);
    actions[8]  = ACT_CLEAR | (32'd20 << 16);
    actions[9]  = ACT_CLEAR;
    prog = irq_frame();
    spin(prog, "spin");
    edge_data();
    start(prog);

    // Line 5 rises and falls while the handler of line 6 runs with IE clear
    env.set_line(6, 1);
    wait_entry("irq_lines", 6, 1, STEP_CYCLES, seen);
    env.set_line(6, 0);
    cycles(50);
    env.set_line(5, 1);
    cycles(100);
    env.set_line(5, 0);
    cycles(1500);
    env.expect_equal("entries of line 5, dropped before it was taken", entries_of(5), 0);

    // Line 8 stays high through three returns
    env.set_line(8, 1);
    wait_entry("irq_lines", 8, 3, STEP_CYCLES, seen);
    env.set_line(8, 0);
    cycles(400);
    env.checks++;
    if (env.sb.irq_pops < 3) env.error($sformatf("irq_lines: only %0d returns", env.sb.irq_pops));

    // One-cycle pulses, which the synchronizer may or may not catch
    for (int pulse = 0; pulse < 8; pulse++) begin
      env.set_line(9, 1);
      cycles(1);
      env.set_line(9, 0);
      cycles(gen.range(30, 200));
    end
    $display("irq_lines: line 8 taken %0d times, line 9 pulses taken %0d times", entries_of(8),
             entries_of(9));
    halt_and_compare("irq_lines");
  endtask

  // --------------------------------------------------------------------------
  // Interrupt in a masked tail iteration
  // --------------------------------------------------------------------------
  // Element loop of count 8 * full + tail. The line rises when the model
  // enters the tail iteration, so the entry lands inside it. The same program
  // runs without the line, and both final states must agree apart from the
  // trap registers and the handler's stack.
  function cas_prog tail_program(int body, int count);
    cas_prog prog;
    enable    = '0;
    enable[0] = 1;
    prio[0]   = 1;
    actions[0] = ACT_MASK;
    prog = irq_frame();
    prog.li(1, 32'h1000);
    prog.li(2, 32'h3000);
    prog.li(3, 32'h1800);
    prog.add_ref(cas_enc::loopi(0, 1, count, 0), "tail_end", FIX_END);
    prog.stop();
    prog.label("body");
    for (int index = 0; index < body; index++) begin
      prog.add(cas_enc::m_imm("VLD", 1 + index % 8, 1, 1));
      prog.add(cas_enc::v0("VADD", 9 + index % 4, 9 + index % 4, 1 + (index + 3) % 8));
      if (index % 3 == 0) prog.add(cas_enc::m_imm("VST", 9 + (index + 1) % 4, 2, 1));
      if (index % 2 == 0) prog.add(cas_enc::i("ADDI", 20 + index % 4, 20 + index % 4, index));
      else prog.add(cas_enc::v1("VMAX", 13 + index % 4, 13 + index % 4, 1 + index % 8));
      prog.stop();
    end
    prog.label("tail_end");
    prog.one(cas_enc::m_imm("VST", 9, 3, 1));
    prog.one(cas_enc::m_imm("VST", 13, 3, 1));
    return prog;
  endfunction

  task automatic tail_run(string name, int body, int count, bit with_irq, output logic [31:0] state[$]);
    cas_prog prog = tail_program(body, count);
    logic [31:0] body_start;
    logic [31:0] body_end;
    bit seen;
    env.core_reset();
    env.sb.irq_log.delete();
    gen = new(seed, env.build_m);
    env.load_random_data(gen);
    start(prog);
    body_start = prog.addr_of("body");
    body_end   = prog.addr_of("tail_end");
    if (with_irq) begin
      longint start_cycle = env.ctl.cycle;
      while (env.ctl.cycle - start_cycle < STEP_CYCLES) begin
        @(negedge env.ctl.clk);
        if (env.model.loop_active[0] && env.model.loop_count[0] < 8 &&
            env.model.pc >= body_start && env.model.pc < body_end)
          break;
      end
      env.set_line(0, 1);
      wait_entry(name, 0, 1, 2000, seen);
      env.set_line(0, 0);
      if (seen) begin
        cas_scoreboard::irq_event_t entry = env.sb.irq_log[0];
        $display("%s: entry at %08h in the tail iteration, tail mask %0d lanes", name, entry.pc,
                 env.model.loop_count[0]);
        env.checks++;
        if (!entry.masked_tail || entry.pc < body_start || entry.pc >= body_end)
          env.error($sformatf("%s: the entry at %08h missed the masked tail iteration", name,
                              entry.pc));
      end
    end
    run_to_end(prog, 200000);

    // Architectural state the interrupt must not disturb
    state.delete();
    for (int index = 1; index < 28; index++) state.push_back(env.model.r[index]);
    for (int index = 0; index < 32; index++)
    for (int word = 0; word < 4; word++) state.push_back(env.model.v[index][32*word+:32]);
    for (int index = 1; index < 8; index++) state.push_back({24'd0, env.model.p[index]});
    state.push_back({27'd0, env.model.sticky});
    state.push_back(env.model.loop_count[0]);
    state.push_back({31'd0, env.model.loop_active[0]});
    for (logic [31:0] addr = 32'h3000; addr < 32'h3000 + 32'(16 * body * (count / 8 + 1));
         addr += 4)
    state.push_back(env.model.get_dtcm_word(addr));
    state.push_back(env.model.get_dtcm_word(32'h1800));
  endtask

  task automatic irq_tail(string name, int body, int count);
    logic [31:0] quiet[$];
    logic [31:0] loud[$];
    tail_run(name, body, count, 0, quiet);
    tail_run(name, body, count, 1, loud);
    env.expect_equal($sformatf("%s: state words", name), loud.size(), quiet.size());
    foreach (quiet[index]) begin
      if (index < loud.size())
        env.expect_equal($sformatf("%s: state word %0d with and without the interrupt", name,
                                   index), loud[index], quiet[index]);
    end
  endtask

  // --------------------------------------------------------------------------
  // Interrupts during DTCM refusals and control-register holds
  // --------------------------------------------------------------------------
  // Lines rise at random while both slots stream on bank 0 and the host (and
  // for refusals a DMA channel) load the bank. Each line falls as soon as its
  // entry is traced, long before the handler returns, so the handlers need
  // not mask it. The host stays with the load, because its driver takes one
  // caller at a time.
  function cas_prog stream_program(bit hold, output logic [31:0] ctrl_bundle);
    cas_prog prog;
    enable = '0;
    for (int line = 0; line < 4; line++) begin
      enable[line]  = 1;
      prio[line]    = 1 + line;
      actions[line] = ACT_CLEAR | (32'(gen.range(0, 4)) << 16);
    end
    prog = irq_frame();
    prog.li(1, 32'h2000);
    prog.li(2, 32'h2400);
    prog.li(3, 32'h2800);
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_SCRATCH));
    ctrl_bundle = '0;
    prog.add_ref(cas_enc::loopi(0, 0, 1000, 0), "stream_end", FIX_END);
    prog.stop();
    prog.add(cas_enc::m_imm("LW", 20, 1, 16));
    prog.add(cas_enc::m_imm("SW", 21, 2, 0));
    prog.stop();
    prog.add(cas_enc::m_imm("LD", 22, 1, -8));
    prog.add(cas_enc::m_imm("SB", 20, 3, 0));
    prog.add(cas_enc::i("ADDI", 21, 21, 3));
    prog.stop();
    if (hold) begin
      ctrl_bundle = prog.here();
      prog.one(cas_enc::m_imm("SW", 21, R_ADDR, 0));
      prog.one(cas_enc::m_imm("LW", 25, R_ADDR, 0));
      prog.one(cas_enc::r("ADD", 26, 26, 25));
    end else begin
      prog.add(cas_enc::m_imm("SW", 22, 2, 0));
      prog.add(cas_enc::m_imm("LW", 25, 3, 0));
      prog.stop();
    end
    prog.label("stream_end");
    spin(prog, "spin");
    return prog;
  endfunction

  task automatic irq_stream(string name, bit hold);
    logic [31:0] ctrl_bundle;
    cas_prog prog = stream_program(hold, ctrl_bundle);
    int during = 0;
    int replaced = 0;
    desc_t desc;
    bit seen;
    env.load_random_data(gen);
    if (!hold) begin
      // Channel 0 writes bank 0 of its area, one 8-byte row every 64 bytes
      desc.dir        = 1;
      desc.src        = SYSTEM_AREA + 32'h7_0000;
      desc.dst        = DMA_AREA;
      desc.row_len    = 8;
      desc.row_count  = 64;
      desc.src_stride = 8;
      desc.dst_stride = 64;
      desc.irq        = 0;
      desc.last       = 0;
      desc.next       = DESC_AREA;
      fill_source(desc);
      write_desc(DESC_AREA, desc);
      setup_channel(0, DESC_AREA, 4, 0);
      env.dma_used = 1;
      start_channel(0);
    end
    start(prog);
    env.sb.scenario = hold ? cas_coverage::SCENARIO_HOLD : cas_coverage::SCENARIO_REFUSAL;
    load_stop = 0;
    fork
      host_load(HOST_AREA, 64, 1);
      begin
        for (int round = 0; round < 30; round++) begin
          int line = gen.range(0, 3);
          longint start_cycle = env.ctl.cycle;
          while (env.sb.irq_pops < env.sb.irq_log.size() && env.ctl.cycle - start_cycle < STEP_CYCLES)
          @(negedge env.ctl.clk);
          cycles(gen.range(20, 120));
          env.set_line(line, 1);
          wait_entry(name, line, entries_of(line) + 1, STEP_CYCLES, seen);
          env.set_line(line, 0);
          if (!seen) break;
        end
        load_stop = 1;
      end
      begin
        longint waits[$];
        int judged = 0;
        while (!load_stop) begin
          @(negedge env.ctl.clk);
          if (env.ctl.arb_wait[0] != 0 || env.ctl.arb_wait[1] != 0) waits.push_back(env.ctl.cycle);
          while (waits.size() > 0 && env.ctl.cycle - waits[0] > 4 * cas_scoreboard::IRQ_WINDOW)
          void'(waits.pop_front());
          while (judged < env.sb.irq_log.size()) begin
            longint at = env.sb.irq_log[judged].cycle;
            bit near = 0;
            foreach (waits[index])
            if (waits[index] <= at && at - waits[index] <= cas_scoreboard::IRQ_WINDOW) near = 1;
            if (near) during++;
            judged++;
          end
        end
      end
    join
    env.sb.scenario = cas_coverage::SCENARIO_NONE;
    if (!hold) begin
      env.sb.arm(ERR_BASE);
      env.host.poke(chan_reg(0, DMA_CTRL), 32'd2);
      dma_settle(0, 1);
    end
    foreach (env.sb.irq_log[index]) if (env.sb.irq_log[index].pc == ctrl_bundle) replaced++;
    $display("%s: %0d entries, %0d within %0d cycles of a waiting load-store request, %0d replaced the control write",
             name, env.sb.irq_log.size(), during, cas_scoreboard::IRQ_WINDOW, replaced);
    env.checks++;
    if (env.sb.irq_log.size() < 30) env.error($sformatf("%s: only %0d entries", name,
                                                         env.sb.irq_log.size()));
    env.checks++;
    if (!hold && during == 0) env.error($sformatf("%s: no entry met a waiting request", name));
    env.checks++;
    if (hold && replaced == 0) env.error($sformatf("%s: no entry replaced the control write", name));
    halt_and_compare(name);
  endtask

  // --------------------------------------------------------------------------
  // TRAP_TVEC written just before an interrupt
  // --------------------------------------------------------------------------
  task automatic irq_tvec();
    cas_prog prog;
    bit seen;
    enable    = '0;
    enable[3] = 1;
    enable[4] = 1;
    prio[3]   = 2;
    prio[4]   = 0;
    actions[3] = ACT_MASK;
    actions[4] = ACT_MASK;
    prog = irq_frame(0);
    busy_loop(prog, 200, "settle");

    // New vector, then IE, with line 3 already high
    prog.add_ref(cas_enc::j("J", 0), "past_alt", FIX_J);
    prog.stop();
    cas_gen::irq_handler(prog, "alt_");
    prog.label("past_alt");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(R_SCRATCH, prog.addr_of("alt_handler"));
    prog.li(25, env.TRAP + 32'(cas_pkg::TRAP_STATUS));
    prog.one(cas_enc::u("MOVI", 26, 1));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::m_imm("SW", 26, 25, 0));
    busy_loop(prog, 100, "after_alt");

    // Line 4 raised to priority 1 by one bundle, the vector moved back by the next
    prog.li(R_ADDR, IRQ + 32'(cas_pkg::IRQ_PRIO));
    prog.li(R_SCRATCH, 32'h0001_0000);
    prog.li(25, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(26, prog.addr_of("handler"));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::m_imm("SW", 26, 25, 0));
    busy_loop(prog, 100, "after_back");
    edge_data();
    start(prog);
    env.set_line(3, 1);
    env.set_line(4, 1);
    wait_entry("irq_tvec", 3, 1, STEP_CYCLES, seen);
    env.set_line(3, 0);
    if (seen)
      env.expect_equal("vector of the entry after the TVEC write", env.sb.irq_log[last_entry_of(3)
                       ].next_pc, prog.addr_of("alt_handler"));
    wait_entry("irq_tvec", 4, 1, STEP_CYCLES, seen);
    env.set_line(4, 0);
    if (seen)
      $display("irq_tvec: line 4 entered at %08h through %08h", env.sb.irq_log[last_entry_of(4)].pc,
               env.sb.irq_log[last_entry_of(4)].next_pc);
    run_to_end(prog, 100000);
  endtask

  // --------------------------------------------------------------------------
  // An interrupt and a fault in one bundle
  // --------------------------------------------------------------------------
  // Line 2 stays high and its handler masks it. Each pattern enables it
  // again a few bundles before a faulting bundle, so the entry replaces the
  // faulting bundle in some of them. The fault must follow the return.
  task automatic irq_fault();
    cas_prog prog;
    logic [31:0] faulting[$];
    int hits = 0;
    enable    = '0;
    prio[2]   = 3;
    actions[2] = ACT_MASK;
    prog = irq_frame();
    prog.li(10, 32'h2002);
    prog.li(11, 32'h000A_0000);
    for (int gap = 0; gap < 5; gap++) begin
      for (int kind = 0; kind < 3; kind++) begin
        logic [25:0] lines = '0;
        lines[2] = 1;
        prog.one(cas_enc::u("MOVI", R_SKIP, (kind == 0) ? 4 : 8));
        write_enable(prog, lines);
        for (int index = 0; index < gap; index++) prog.one(cas_enc::i("ADDI", 20, 20, 1));
        faulting.push_back(prog.here());
        case (kind)
          0: prog.one(cas_enc::m_imm("LW", 21, 10, 0));
          1: begin
            prog.add(cas_enc::m_imm("LW", 22, 11, 0));
            prog.add(cas_enc::i("ADDI", 23, 23, 1));
            prog.stop();
          end
          default: begin
            prog.add(cas_enc::i("ADDI", 24, 24, 1));
            prog.add(cas_enc::i("ADDI", 25, 25, 1));
            prog.stop();
          end
        endcase
        busy_loop(prog, 20, $sformatf("cool_%0d_%0d", gap, kind));
      end
    end

    // RETT of an interrupt with nothing on the stack
    prog.li(25, env.TRAP + 32'(cas_pkg::TRAP_CAUSE));
    prog.li(26, 32'h8000_0003);
    prog.one(cas_enc::m_imm("SW", 26, 25, 0));
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::rett());
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    edge_data();
    start(prog);
    env.set_line(2, 1);
    run_to_end(prog, 200000);
    env.set_line(2, 0);
    env.expect_equal("NEST_FAULT traps", env.sb.cause_count.exists(int'(cas_pkg::CAUSE_NEST_FAULT)) ?
                     env.sb.cause_count[int'(cas_pkg::CAUSE_NEST_FAULT)] : 0, 1);
    foreach (env.sb.irq_log[index]) begin
      foreach (faulting[at]) if (env.sb.irq_log[index].pc == faulting[at]) hits++;
    end
    $display("irq_fault: %0d entries, %0d replaced a faulting bundle", env.sb.irq_log.size(), hits);
    env.expect_equal("entries, one a pattern", env.sb.irq_log.size(), 15);
    env.checks++;
    if (hits == 0) env.error("irq_fault: no entry replaced a faulting bundle");
  endtask

  // --------------------------------------------------------------------------
  // Wait for interrupt
  // --------------------------------------------------------------------------
  task automatic irq_wfi();
    cas_prog prog;
    logic [31:0] wake_ie;
    logic [31:0] wake_quiet;
    logic [25:0] lines;
    int commits;
    bit seen;
    enable    = '0;
    enable[6] = 1;
    enable[7] = 1;
    prio[6]   = 2;
    prio[7]   = 2;
    prio[8]   = 3;
    actions[6] = ACT_MASK;
    actions[8] = ACT_MASK;
    prog = irq_frame();

    // Woken with IE set: the entry saves the address after the WFI
    prog.one(cas_enc::wfi());
    wake_ie = prog.here();
    prog.one(cas_enc::i("ADDI", 20, 20, 1));

    // Woken with IE clear: execution continues and nothing is entered
    set_ie(prog, 0);
    prog.one(cas_enc::wfi());
    wake_quiet = prog.here();
    prog.one(cas_enc::i("ADDI", 21, 21, 1));
    lines = '0;
    lines[8] = 1;
    write_enable(prog, lines);

    // A source already eligible: no wait
    busy_loop(prog, 20, "eligible_settle");
    prog.one(cas_enc::wfi());
    prog.one(cas_enc::i("ADDI", 22, 22, 1));
    set_ie(prog, 1);
    busy_loop(prog, 50, "wfi_tail");
    edge_data();
    start(prog);

    wait_waiting("irq_wfi", STEP_CYCLES, seen);
    commits = env.sb.commits;
    cycles(80);
    env.expect_equal("bundles during the wait with IE set", env.sb.commits, commits);
    env.set_line(6, 1);
    wait_entry("irq_wfi", 6, 1, 200, seen);
    env.set_line(6, 0);
    if (seen) env.expect_equal("EPC of the WFI wake", env.sb.irq_log[0].pc, wake_ie);

    wait_waiting("irq_wfi", STEP_CYCLES, seen);
    commits = env.sb.commits;
    cycles(80);
    env.expect_equal("bundles during the wait with IE clear", env.sb.commits, commits);
    begin
      longint raised;
      @(negedge env.ctl.clk);
      raised = env.ctl.cycle;
      env.set_line(7, 1);
      while (env.sb.commits == commits && env.ctl.cycle - raised < 200) @(negedge env.ctl.clk);
      $display("irq_wfi: with IE clear the next bundle committed in cycle %0d from the sampling edge",
               int'(env.ctl.cycle - raised));
      cycles(100);
    end
    env.set_line(7, 0);
    env.expect_equal("entries of line 7 with IE clear", entries_of(7), 0);
    env.checks++;
    if (env.sb.commits == commits) env.error("irq_wfi: the core did not leave WFI with IE clear");

    // Line 8 high before it is enabled
    env.set_line(8, 1);
    run_to_end(prog, 100000);
    env.set_line(8, 0);
    env.expect_equal("entries of line 8 after IE is set again", entries_of(8), 1);
  endtask

  // A debug halt during the wait, and a single step of a WFI bundle
  task automatic irq_wfi_debug();
    cas_prog prog;
    logic [31:0] after_wait;
    logic [31:0] step_wfi;
    logic [31:0] value;
    bit seen;
    bit left_halt;
    enable = '0;
    prog = irq_frame();
    prog.one(cas_enc::wfi());
    after_wait = prog.here();
    prog.one(cas_enc::i("ADDI", 20, 20, 1));
    busy_loop(prog, 10, "between");
    step_wfi = prog.here();
    prog.one(cas_enc::wfi());
    prog.one(cas_enc::i("ADDI", 21, 21, 1));
    edge_data();
    start(prog);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_ADDR) + 32'h8, step_wfi);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'd1);

    // Halt in the wait
    wait_waiting("irq_wfi_debug", STEP_CYCLES, seen);
    cycles(50);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd1);
    cycles(50);
    env.expect_equal("halted in WFI", env.ctl.halted, 1'b1);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal("DBG_STATUS after a halt in WFI", value, 32'h3);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
    env.expect_equal("DBG_PC after a halt in WFI", value, after_wait);
    env.model.waiting = 0;
    env.compare_state(32'h0, 32'h0, 0);

    // On to the breakpoint, then one step over the WFI
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    env.wait_stop(5000, left_halt);
    cycles(8);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal("DBG_STATUS at the WFI breakpoint", value, 32'h7);
    env.expect_equal("model at the WFI breakpoint", env.model.pc, step_wfi);
    env.sb.irq_check_off = 1;
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd4);
    cycles(60);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
    env.expect_equal("DBG_STATUS after a step over WFI", value, 32'h5);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
    env.expect_equal("DBG_PC after a step over WFI", value, step_wfi + 32'd4);
    env.expect_equal("model after a step over WFI", env.model.pc, step_wfi + 32'd4);
    env.model.waiting    = 0;
    env.sb.irq_check_off = 0;
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'd0);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    run_to_end(prog, 100000);
  endtask

  // --------------------------------------------------------------------------
  // Core reset in a nested handler
  // --------------------------------------------------------------------------
  task automatic irq_core_reset();
    cas_prog prog;
    logic [31:0] value;
    logic [1:0] resp;
    bit seen;
    enable = '0;
    enable[0]        = 1;
    enable[1]        = 1;
    enable[2]        = 1;
    enable[DOORBELL] = 1;
    prio[0]        = 2;
    prio[1]        = 5;
    prio[2]        = 9;
    prio[DOORBELL] = 1;
    for (int line = 0; line < 3; line++) actions[line] = ACT_MASK | ACT_NEST | (32'd3000 << 16);
    prog = irq_frame();
    spin(prog, "spin");
    edge_data();
    start(prog);
    for (int line = 0; line < 3; line++) begin
      env.set_line(line, 1);
      wait_entry("irq_core_reset", line, 1, STEP_CYCLES, seen);
      if (line > 0) env.set_line(line, 0);
      cycles(80);
    end
    host_doorbell();
    env.expect_equal("depth before the core reset", env.model.irq_stack.size(), 3);

    // Reset with line 0 still high, a doorbell lost inside it
    env.sb.armed = 0;
    env.sb.quiet = 1;
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_CTRL), 32'd1);
    cycles(4);
    env.host.read32(IRQ + 32'(cas_pkg::IRQ_LEVEL), value, resp);
    env.expect_equal("IRQ page response in core reset", resp, RESP_SLVERR);
    env.host.read32(env.TRAP + 32'(cas_pkg::TRAP_EPC), value, resp);
    env.expect_equal("TRAP page response in core reset", resp, RESP_SLVERR);
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_DOORBELL_C), 32'd1);
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_CTRL), 32'd0);
    env.model.core_reset();
    env.sb.irq_reset();
    env.sb.clear();
    cycles(8);
    env.sb.quiet = 0;
    env.compare_irq();
    env.host.peek(env.TRAP + 32'(cas_pkg::TRAP_STATUS), value);
    env.expect_equal("TRAP_STATUS after the core reset", value, 32'h4);

    // A fresh program takes line 0 from level 0 at priority 1
    defaults();
    enable[0] = 1;
    prio[0]   = 1;
    prog = irq_frame();
    busy_loop(prog, 300, "fresh");
    start(prog);
    wait_entry("irq_core_reset", 0, 1, STEP_CYCLES, seen);
    env.set_line(0, 0);
    if (seen) begin
      env.expect_equal("level under the entry after the reset", env.sb.irq_log[0].level_before, 0);
      env.expect_equal("depth of the entry after the reset", env.sb.irq_log[0].depth, 1);
    end
    run_to_end(prog, 100000);
  endtask

  // --------------------------------------------------------------------------
  // Latency
  // --------------------------------------------------------------------------
  // Cycles from the one that the sampling edge starts up to and including
  // the cycle in which the handler's first bundle is in EX2, which is the
  // cycle its commit is traced. The line rises at a falling edge, so the
  // sampling edge is the next rising one.
  task automatic irq_latency();
    cas_prog prog;
    int figures[$];
    bit seen;
    enable    = '0;
    enable[0] = 1;
    prio[0]   = 1;
    actions[0] = ACT_MASK;
    prog = irq_frame();
    prog.label("again");
    busy_loop(prog, 1000, "quiet_end");
    write_enable(prog, 25'h1);
    prog.add_ref(cas_enc::j("J", 0), "again", FIX_J);
    prog.stop();
    edge_data();
    start(prog);
    for (int round = 0; round < 6; round++) begin
      longint raised;
      wait_pc("irq_latency", prog.addr_of("again"), STEP_CYCLES, seen);
      cycles(gen.range(50, 400));
      @(negedge env.ctl.clk);
      raised = env.ctl.cycle;
      env.set_line(0, 1);
      wait_entry("irq_latency", 0, round + 1, 500, seen);
      cycles(20);
      env.set_line(0, 0);
      if (!seen) continue;
      begin
        cas_scoreboard::irq_event_t entry = env.sb.irq_log[$];
        int latency = int'(entry.handler_cycle - raised);
        $display("irq_latency: round %0d, entry in cycle %0d and handler in EX2 in cycle %0d from the sampling edge",
                 round, int'(entry.cycle - raised), latency);
        figures.push_back(latency);
        env.expect_equal($sformatf("latency of round %0d", round), latency, LATENCY_TARGET);
      end
    end
    $display("irq_latency: measured %p, target %0d cycles", figures, LATENCY_TARGET);
    halt_and_compare("irq_latency");
  endtask

  // --------------------------------------------------------------------------
  // Entry from user mode in a non-zero domain
  // --------------------------------------------------------------------------
  // The user code leaves through RETT with PDOMAIN set. The handler loads
  // TRAP_STATUS into r29, which the scoreboard matches against the model. A
  // control-register load after the returns must fault with PRIVILEGED.
  localparam logic [2:0] USER_DOMAIN = 3'd5;

  task automatic irq_user();
    cas_prog prog;
    logic [31:0] user_code;
    logic [31:0] status_in_handler = {21'd0, USER_DOMAIN, 4'd0, 4'b0110};
    int sources[4] = '{4, DOORBELL, 4, DOORBELL};
    bit seen;
    enable           = '0;
    enable[4]        = 1;
    enable[DOORBELL] = 1;
    prio[4]          = 3;
    prio[DOORBELL]   = 6;
    actions[4]        = ACT_CLEAR | (32'd60 << 16);
    actions[DOORBELL] = ACT_CLEAR;
    prog = irq_frame(0);
    prog.add_ref(cas_enc::j("J", 0), "leave", FIX_J);
    prog.stop();

    // User code
    user_code = prog.here();
    for (int pass = 0; pass < 3; pass++) busy_loop(prog, 1000, $sformatf("user_busy_%0d", pass));
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_SCRATCH));
    prog.one(cas_enc::u("MOVI", R_SKIP, 4));
    prog.one(cas_enc::m_imm("LW", 20, R_ADDR, 0));
    prog.one(cas_enc::u("MOVI", R_SKIP, 0));
    prog.one(cas_enc::i("ADDI", 21, 21, 1));
    prog.add_ref(cas_enc::j("J", 0), "done", FIX_J);
    prog.stop();

    // Into user mode with IE from PIE
    prog.label("leave");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_STATUS));
    prog.li(R_SCRATCH, {21'd0, USER_DOMAIN, 8'h02});
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_EPC));
    prog.li(R_SCRATCH, user_code);
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.one(cas_enc::rett());
    prog.label("done");
    edge_data();
    start(prog);

    wait_pc("irq_user", user_code, STEP_CYCLES, seen);
    foreach (sources[round]) begin
      int source = sources[round];
      int taken = entries_of(source);
      longint start_cycle = env.ctl.cycle;
      cycles(gen.range(30, 200));
      env.expect_equal($sformatf("irq_user: round %0d, model in user mode before the event", round),
                       {env.model.priv, env.model.domain}, {1'b0, USER_DOMAIN});
      if (source == DOORBELL) host_doorbell();
      else env.set_line(source, 1);
      wait_entry("irq_user", source, taken + 1, 2000, seen);
      if (source < 16) env.set_line(source, 0);
      if (!seen) break;
      env.expect_equal($sformatf("irq_user: round %0d, STATUS after the entry", round),
                       env.model.status_value(), status_in_handler);
      env.expect_equal($sformatf("irq_user: round %0d, domain after the entry", round),
                       env.model.domain, USER_DOMAIN);
      while (env.sb.irq_pops < env.sb.irq_log.size() && env.ctl.cycle - start_cycle < STEP_CYCLES)
      @(negedge env.ctl.clk);
      env.expect_equal($sformatf("irq_user: round %0d, privilege and domain after RETT", round),
                       {env.model.priv, env.model.domain}, {1'b0, USER_DOMAIN});
    end
    run_to_end(prog, 200000);
    env.expect_equal("irq_user: entries", env.sb.irq_log.size(), 4);
    env.expect_equal("irq_user: PRIVILEGED traps after the returns",
                     env.sb.cause_count.exists(int'(cas_pkg::CAUSE_PRIVILEGED)) ?
                     env.sb.cause_count[int'(cas_pkg::CAUSE_PRIVILEGED)] : 0, 1);
  endtask

  // --------------------------------------------------------------------------
  // Host access to the IRQ page and its lock
  // --------------------------------------------------------------------------
  // The core stays halted. Every access is made from this one thread,
  // because the host driver takes one caller at a time.
  task automatic host_irq_write(string what, logic [11:0] offset, logic [31:0] value,
                                logic [1:0] expected);
    logic [ 1:0] resp;
    logic [31:0] unused;
    bit          any;
    env.sb.host_irq_begin();
    env.host.write32(IRQ + 32'(offset), value, resp);
    env.expect_equal($sformatf("%s: write response", what), resp, expected);
    if (expected == RESP_OKAY)
      void'(env.model.ctrl_access({cas_pkg::PAGE_IRQ, offset}, 1, value, unused, 1, any));
    env.sb.host_irq_end();
  endtask

  task automatic host_irq_read(string what, logic [11:0] offset, logic [31:0] expected);
    logic [31:0] value;
    logic [ 1:0] resp;
    env.host.read32(IRQ + 32'(offset), value, resp);
    env.expect_equal($sformatf("%s: read of %03h", what, offset), {resp, value}, {RESP_OKAY,
                     expected});
  endtask

  task automatic irq_host_page();
    logic [11:0] prio_offset[4];
    logic [11:0] unmapped[4] = '{12'h020, 12'h024, 12'h100, 12'hFFC};
    logic [31:0] value;
    logic [1:0] resp;
    logic [25:0] latched;
    bit seen;
    foreach (prio_offset[index]) prio_offset[index] = cas_pkg::IRQ_PRIO + 12'(4 * index);
    env.irq_used = 1;

    // Reset values
    host_irq_read("reset", cas_pkg::IRQ_PENDING, 32'h0);
    host_irq_read("reset", cas_pkg::IRQ_ENABLE, 32'h0);
    host_irq_read("reset", cas_pkg::IRQ_LEVEL, 32'h0);
    host_irq_read("reset", cas_pkg::IRQ_ACTIVE, 32'h0);
    foreach (prio_offset[index]) host_irq_read("reset", prio_offset[index], 32'h0);

    // Enable and priorities, masks taken from the register table
    host_irq_write("IRQ_ENABLE all ones", cas_pkg::IRQ_ENABLE, 32'hFFFF_FFFF, RESP_OKAY);
    host_irq_read("IRQ_ENABLE all ones", cas_pkg::IRQ_ENABLE, 32'h03FF_FFFF);
    foreach (prio_offset[index]) begin
      host_irq_write("IRQ_PRIO all ones", prio_offset[index], 32'hFFFF_FFFF, RESP_OKAY);
      host_irq_read("IRQ_PRIO all ones", prio_offset[index], (index == 3) ? 32'hFF : 32'hFFFF_FFFF);
    end
    for (int round = 0; round < 8; round++) begin
      logic [31:0] data = env.host.next();
      int index = gen.range(0, 3);
      host_irq_write("IRQ_ENABLE", cas_pkg::IRQ_ENABLE, data, RESP_OKAY);
      host_irq_read("IRQ_ENABLE", cas_pkg::IRQ_ENABLE, data & 32'h03FF_FFFF);
      data = env.host.next();
      host_irq_write("IRQ_PRIO", prio_offset[index], data, RESP_OKAY);
      host_irq_read("IRQ_PRIO", prio_offset[index], (index == 3) ? (data & 32'hFF) : data);
    end
    env.compare_irq();

    // Read-only registers and unmapped offsets
    host_irq_write("IRQ_LEVEL", cas_pkg::IRQ_LEVEL, 32'h0000_0F0F, RESP_SLVERR);
    host_irq_write("IRQ_ACTIVE", cas_pkg::IRQ_ACTIVE, 32'h0000_FFFE, RESP_SLVERR);
    host_irq_read("after read-only writes", cas_pkg::IRQ_LEVEL, 32'h0);
    host_irq_read("after read-only writes", cas_pkg::IRQ_ACTIVE, 32'h0);
    foreach (unmapped[index]) begin
      host_irq_write($sformatf("unmapped %03h", unmapped[index]), unmapped[index], 32'hFFFF_FFFF,
                     RESP_SLVERR);
      env.host.read32(IRQ + 32'(unmapped[index]), value, resp);
      env.expect_equal($sformatf("unmapped %03h: read response", unmapped[index]), resp,
                       RESP_SLVERR);
    end
    env.compare_irq();

    // Latched sources from the doorbell and DMA, lines high on the EXT bits
    host_doorbell();
    for (int channel = 0; channel < CHANNELS; channel += 2) begin
      dma_done_start(channel);
      dma_settle(channel, 0);
    end
    env.sysmem.latency_min = 30;
    env.sysmem.latency_max = 60;
    dma_error_start(1);
    dma_settle(1, 1);
    env.set_lines(16'hA5C3);
    cycles(4);
    latched                   = '0;
    latched[DOORBELL]         = 1;
    latched[DONE_BASE]        = 1;
    latched[DONE_BASE+2]      = 1;
    latched[ERR_BASE+1]       = 1;
    host_irq_read("latched sources", cas_pkg::IRQ_PENDING, {6'd0, latched | 26'h0A5C3});
    env.compare_irq();

    // W1C: zeros and EXT bits change nothing, then one bit at a time
    host_irq_write("IRQ_PENDING zeros", cas_pkg::IRQ_PENDING, 32'h0, RESP_OKAY);
    host_irq_write("IRQ_PENDING EXT bits", cas_pkg::IRQ_PENDING, 32'h0000_FFFF, RESP_OKAY);
    host_irq_read("after EXT writes", cas_pkg::IRQ_PENDING, {6'd0, latched | 26'h0A5C3});
    host_irq_write("IRQ_PENDING DMA_DONE(2)", cas_pkg::IRQ_PENDING, 32'h0004_0000, RESP_OKAY);
    latched[DONE_BASE+2] = 0;
    host_irq_read("after clearing DMA_DONE(2)", cas_pkg::IRQ_PENDING, {6'd0, latched | 26'h0A5C3});
    host_irq_write("IRQ_PENDING every bit", cas_pkg::IRQ_PENDING, 32'hFFFF_FFFF, RESP_OKAY);
    latched = '0;
    host_irq_read("after clearing all", cas_pkg::IRQ_PENDING, 32'h0000_A5C3);
    env.set_lines('0);
    cycles(4);
    host_irq_read("lines low", cas_pkg::IRQ_PENDING, 32'h0);
    env.compare_irq();

    // Lock: writes refused, reads and the doorbell still work
    env.host.write32(env.MPU + 32'(cas_pkg::MPU_CTRL), 32'h2, resp);
    env.expect_equal("MPU_CTRL.LOCK write response", resp, RESP_OKAY);
    env.model.mpu_ctrl = 32'h2;
    host_irq_write("locked IRQ_ENABLE", cas_pkg::IRQ_ENABLE, ~env.model.irq_enable, RESP_SLVERR);
    foreach (prio_offset[index])
      host_irq_write("locked IRQ_PRIO", prio_offset[index], ~env.model.irq_prio[index], RESP_SLVERR);
    host_irq_write("locked IRQ_LEVEL", cas_pkg::IRQ_LEVEL, 32'h1, RESP_SLVERR);
    host_irq_write("locked IRQ_ACTIVE", cas_pkg::IRQ_ACTIVE, 32'h2, RESP_SLVERR);
    host_irq_write("locked unmapped", 12'h020, 32'h1, RESP_SLVERR);
    env.compare_irq();
    host_doorbell();
    host_irq_read("doorbell under the lock", cas_pkg::IRQ_PENDING, 32'h0100_0000);
    host_irq_write("locked IRQ_PENDING", cas_pkg::IRQ_PENDING, 32'hFFFF_FFFF, RESP_SLVERR);
    host_irq_read("after a locked W1C", cas_pkg::IRQ_PENDING, 32'h0100_0000);
    env.compare_irq();

    // Core reset: TRAP and IRQ pages refused, IRQ state back to reset
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_CTRL), 32'd1);
    cycles(4);
    env.host.read32(IRQ + 32'(cas_pkg::IRQ_ENABLE), value, resp);
    env.expect_equal("IRQ read in core reset", resp, RESP_SLVERR);
    env.host.write32(IRQ + 32'(cas_pkg::IRQ_ENABLE), 32'h1, resp);
    env.expect_equal("IRQ write in core reset", resp, RESP_SLVERR);
    env.host.read32(env.TRAP + 32'(cas_pkg::TRAP_STATUS), value, resp);
    env.expect_equal("TRAP read in core reset", resp, RESP_SLVERR);
    env.host.write32(env.TRAP + 32'(cas_pkg::TRAP_SCRATCH), 32'h1234, resp);
    env.expect_equal("TRAP write in core reset", resp, RESP_SLVERR);
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_DOORBELL_C), 32'd1);
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_CTRL), 32'd0);
    env.model.core_reset();
    env.sb.irq_reset();
    cycles(8);
    host_irq_read("after the core reset", cas_pkg::IRQ_PENDING, 32'h0);
    host_irq_read("after the core reset", cas_pkg::IRQ_ENABLE, 32'h0);
    env.host.peek(env.TRAP + 32'(cas_pkg::TRAP_SCRATCH), value);
    env.expect_equal("TRAP_SCRATCH after the core reset", value, env.model.scratch);
    env.compare_irq();

    // Core writes are not affected by the lock
    begin
      cas_prog prog = new();
      prog.li(R_ADDR, IRQ + 32'(cas_pkg::IRQ_ENABLE));
      prog.li(20, 32'h0123_4567);
      prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
      prog.one(cas_enc::m_imm("LW", 21, R_ADDR, 0));
      prog.li(R_ADDR, IRQ + 32'(cas_pkg::IRQ_PRIO));
      prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
      prog.one(cas_enc::m_imm("LW", 22, R_ADDR, 0));
      finish(prog);
      env.load_random_data(gen);
      env.run_and_compare(prog);
      env.expect_equal("core write of IRQ_ENABLE under the lock", env.model.r[21], 32'h0123_4567 &
                       32'h03FF_FFFF);
    end
  endtask

  // --------------------------------------------------------------------------
  // W1C meeting a new DMA_DONE event
  // --------------------------------------------------------------------------
  // The done pulse is not visible at the top, so each attempt brackets it by
  // channel STATUS reads around the W1C. Idle before the W1C means the event
  // came first and the clear must win. Busy after the W1C response means the
  // event came after, and the bit must be set. Otherwise the event fell
  // inside the W1C access, where the bench cannot order the two, and either
  // outcome is accepted and counted.
  task automatic irq_clear_race();
    int counts[3] = '{0, 0, 0};
    int set_in_window = 0;
    int attempts = 80;
    env.irq_used = 1;
    env.sysmem.latency_min = 10;
    env.sysmem.latency_max = 40;
    for (int attempt = 0; attempt < attempts; attempt++) begin
      int channel = attempt % CHANNELS;
      int source = DONE_BASE + channel;
      logic [31:0] status_first;
      logic [31:0] status_last;
      logic [31:0] status;
      logic [31:0] pending;
      logic [1:0] resp;
      int order;
      dma_done_start(channel);
      cycles(gen.range(0, 90));
      env.host.peek(chan_reg(channel, DMA_STATUS), status_first);
      env.sb.host_irq_begin();
      env.host.write32(IRQ + 32'(cas_pkg::IRQ_PENDING), 32'(1) << source, resp);
      env.host.peek(chan_reg(channel, DMA_STATUS), status_last);
      env.expect_equal($sformatf("attempt %0d: W1C response", attempt), resp, RESP_OKAY);
      wait_channel(channel, 50000, status);
      env.sb.disarm(source, 0);
      cycles(4);
      env.host.peek(IRQ + 32'(cas_pkg::IRQ_PENDING), pending);
      order = (status_first[0] === 1'b0) ? 0 : (status_last[0] === 1'b1) ? 2 : 1;
      counts[order]++;
      env.checks++;
      case (order)
        0:
        if (pending[source])
          env.error($sformatf("irq_clear_race: attempt %0d, DMA_DONE(%0d) set after an earlier event",
                              attempt, channel));
        2:
        if (!pending[source])
          env.error($sformatf("irq_clear_race: attempt %0d, DMA_DONE(%0d) lost a later event",
                              attempt, channel));
        default: if (pending[source]) set_in_window++;
      endcase
      env.model.irq_latched[source] = pending[source];

      // Leave the bit clear for the next attempt of the channel
      env.host.poke(IRQ + 32'(cas_pkg::IRQ_PENDING), 32'(1) << source);
      env.model.irq_latched[source] = 1'b0;
      env.sb.host_irq_end();
    end
    $display("irq_clear_race: %0d attempts, event first %0d, W1C first %0d, unordered %0d (%0d set)",
             attempts, counts[0], counts[2], counts[1], set_in_window);
    env.checks++;
    if (counts[0] == 0 || counts[2] == 0)
      env.error("irq_clear_race: the offsets did not cover both orders");
    env.compare_irq();

    // The core reads the page back
    begin
      cas_prog prog = new();
      prog.li(R_ADDR, IRQ);
      prog.one(cas_enc::m_imm("LW", 20, R_ADDR, 1));
      prog.one(cas_enc::m_imm("LW", 21, R_ADDR, 0));
      finish(prog);
      env.load_random_data(gen);
      env.run_and_compare(prog);
    end
  endtask

  // --------------------------------------------------------------------------
  // Single step with an eligible source
  // --------------------------------------------------------------------------
  task automatic irq_step();
    cas_prog prog;
    logic [31:0] stop_at;
    logic [31:0] value;
    int commits;
    int entries;
    bit seen;
    bit left_halt;
    enable     = '0;
    enable[7]  = 1;
    prio[7]    = 4;
    actions[7] = ACT_MASK;
    prog = irq_frame();
    busy_loop(prog, 100, "settle");
    stop_at = prog.here();
    for (int index = 0; index < 12; index++)
      prog.one(cas_enc::i("ADDI", 20 + index % 4, 20 + index % 4, index + 1));
    busy_loop(prog, 200, "after_step");
    edge_data();
    start(prog);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_ADDR) + 32'h8, stop_at);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'd1);
    env.wait_stop(STEP_CYCLES, left_halt);
    cycles(8);
    env.expect_equal("irq_step: model at the breakpoint", env.model.pc, stop_at);
    env.expect_equal("irq_step: IE at the breakpoint", env.model.ie, 1'b1);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL) + 32'h8, 32'd0);

    // Line high while halted, then steps
    env.sb.irq_check_off = 1;
    env.set_line(7, 1);
    cycles(60);
    env.expect_equal("irq_step: entries while halted", env.sb.irq_log.size(), 0);
    for (int step = 0; step < 6; step++) begin
      logic [31:0] pc_first = env.model.pc;
      commits = env.sb.commits;
      entries = env.sb.irq_log.size();
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd4);
      cycles(60);
      env.expect_equal($sformatf("irq_step: step %0d halted", step), env.ctl.halted, 1'b1);
      env.expect_equal($sformatf("irq_step: bundles in step %0d", step), env.sb.commits - commits,
                       1);
      env.expect_equal($sformatf("irq_step: entries in step %0d", step), env.sb.irq_log.size(),
                       entries);
      env.expect_equal($sformatf("irq_step: model after step %0d", step), env.model.pc,
                       pc_first + 32'd4);
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
      env.expect_equal($sformatf("irq_step: DBG_STATUS after step %0d", step), value, 32'h5);
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
      env.expect_equal($sformatf("irq_step: DBG_PC after step %0d", step), value, env.model.pc);
    end

    // Resume: the entry replaces the next bundle
    value = env.model.pc;
    env.sb.irq_check_off = 0;
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    wait_entry("irq_step", 7, 1, 200, seen);
    env.set_line(7, 0);
    if (seen) env.expect_equal("irq_step: EPC of the entry after the resume", env.sb.irq_log[0].pc,
                               value);
    run_to_end(prog, 100000);
  endtask

  // --------------------------------------------------------------------------
  // Interrupt against an MPU write held by DMA traffic
  // --------------------------------------------------------------------------
  // Region 0 grants everything, so the MPU is on without denying anything.
  // The loop rewrites the limit of region 1 with a new value each pass while
  // channel 0 streams from slow memory, which holds each write in EX2. The
  // handler of this test loads region 1 into r28, so a write made by a
  // replaced bundle shows as a register mismatch in the scoreboard. The
  // bundle after the write reads the register back.
  task automatic irq_mpu_hold();
    cas_prog prog;
    logic [31:0] region = env.MPU + 32'h110;
    logic [31:0] write_bundle;
    int replaced = 0;
    desc_t desc;
    bit seen;
    enable = '0;
    for (int line = 0; line < 3; line++) begin
      enable[line] = 1;
      prio[line]   = 2 + line;
    end
    prog = new();
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();
    prog.label("handler");
    prog.li(30, region);
    prog.one(cas_enc::m_imm("LW", 28, 30, 1));
    prog.one(cas_enc::m_imm("LW", 28, 30, 0));
    prog.one(cas_enc::u("MOVI", 31, 40));
    prog.one(cas_enc::u("MOVI", 29, 0));
    prog.label("handler_delay");
    prog.one(cas_enc::i("ADDI", 31, 31, -1));
    prog.add_ref(cas_enc::b("BNE", 31, 29, 0), "handler_delay", FIX_B);
    prog.stop();
    prog.one(cas_enc::m_imm("LW", 28, 30, 0));
    prog.one(cas_enc::rett());
    prog.label("start");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(R_SCRATCH, prog.addr_of("handler"));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    begin
      logic [31:0] words[4];
      prio_words(words);
      cas_gen::irq_config(prog, enable, words);
    end
    mpu_region(prog, 0, 32'h0, 32'hFFFF_FFC0, 3'b111, 24'hFF_FFFF);
    mpu_region(prog, 1, 32'h4000, 32'h4000, 3'b011, 24'h0);
    prog.li(R_ADDR, env.MPU);
    prog.one(cas_enc::u("MOVI", 20, 1));
    prog.one(cas_enc::m_imm("SW", 20, R_ADDR, 0));
    set_ie(prog, 1);

    // Each pass writes a new limit and reads it back
    prog.li(25, region + 32'h4);
    prog.li(26, 32'h0000_4000);
    prog.add_ref(cas_enc::loopi(0, 0, 400, 0), "rewrite_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::i("ADDI", 26, 26, 64));
    write_bundle = prog.here();
    prog.one(cas_enc::m_imm("SW", 26, 25, 0));
    prog.one(cas_enc::m_imm("LW", 27, 25, 0));
    prog.one(cas_enc::r("ADD", 23, 23, 27));
    prog.label("rewrite_end");
    prog.li(24, env.MPU);
    prog.one(cas_enc::u("MOVI", 20, 0));
    prog.one(cas_enc::m_imm("SW", 20, 24, 0));
    finish(prog);

    // Channel 0 copies from slow system memory into its area without end
    env.load_random_data(gen);
    env.sysmem.latency_min = 30;
    env.sysmem.latency_max = 70;
    desc.dir        = 1;
    desc.src        = SYSTEM_AREA + 32'h6_0000;
    desc.dst        = DMA_AREA;
    desc.row_len    = 64;
    desc.row_count  = 16;
    desc.src_stride = 256;
    desc.dst_stride = 0;
    desc.irq        = 0;
    desc.last       = 0;
    desc.next       = DESC_AREA;
    fill_source(desc);
    write_desc(DESC_AREA, desc);
    setup_channel(0, DESC_AREA, 4, 0);
    env.dma_used = 1;
    start_channel(0);
    env.irq_used = 1;
    env.load_program(prog);
    env.begin_run(prog);

    // Lines rise while no handler runs and fall once entered
    for (int round = 0; round < 40; round++) begin
      int line = gen.range(0, 2);
      longint start_cycle = env.ctl.cycle;
      while (env.sb.irq_pops < env.sb.irq_log.size() && env.ctl.cycle - start_cycle < STEP_CYCLES)
      @(negedge env.ctl.clk);
      if (env.sb.done) break;
      cycles(gen.range(5, 90));
      env.set_line(line, 1);
      wait_entry("irq_mpu_hold", line, entries_of(line) + 1, STEP_CYCLES, seen);
      env.set_line(line, 0);
      if (!seen) break;
    end
    run_to_end(prog, 400000);
    env.sb.arm(ERR_BASE);
    env.host.poke(chan_reg(0, DMA_CTRL), 32'd2);
    dma_settle(0, 1);

    foreach (env.sb.irq_log[index]) if (env.sb.irq_log[index].pc == write_bundle) replaced++;
    $display("irq_mpu_hold: %0d entries, %0d replaced the MPU write", env.sb.irq_log.size(),
             replaced);
    for (int word = 0; word < 4; word++) begin
      logic [31:0] value;
      logic [31:0] expected[4];
      expected = '{env.model.rgn_base[1], env.model.rgn_limit[1], env.model.rgn_sup[1],
                   env.model.rgn_user[1]};
      env.host.peek(region + 32'(4 * word), value);
      env.expect_equal($sformatf("irq_mpu_hold: region 1 word %0d", word), value, expected[word]);
    end
    env.expect_equal("irq_mpu_hold: final limit", env.model.rgn_limit[1], 32'h4000 + 32'(64 * 400));
    env.checks++;
    if (env.sb.irq_log.size() < 20)
      env.error($sformatf("irq_mpu_hold: only %0d entries", env.sb.irq_log.size()));
    env.checks++;
    if (replaced == 0) env.error("irq_mpu_hold: no entry replaced the MPU write");
  endtask

  // --------------------------------------------------------------------------
  // Latency of the core-written doorbell
  // --------------------------------------------------------------------------
  // The event cycle is the cycle in which the store to SYS_DOORBELL_C is
  // traced as committed. The figure is the count of cycles from it to the
  // cycle in which the handler's first bundle is traced in EX2.
  localparam int INTERNAL_LATENCY_TARGET = 7;

  task automatic irq_latency_internal();
    cas_prog prog;
    logic [31:0] rings[8];
    int figures[$];
    bit seen;
    enable           = '0;
    enable[DOORBELL] = 1;
    prio[DOORBELL]   = 2;
    actions[DOORBELL] = ACT_CLEAR;
    prog = irq_frame();
    prog.li(24, env.SYS + 32'(cas_pkg::SYS_DOORBELL_C));
    prog.one(cas_enc::u("MOVI", 25, 1));
    foreach (rings[round]) begin
      busy_loop(prog, 40 + 7 * round, $sformatf("quiet_%0d", round));
      rings[round] = prog.here();
      prog.one(cas_enc::m_imm("SW", 25, 24, 0));
      for (int index = 0; index < 40; index++)
        prog.one(cas_enc::i("ADDI", 20 + index % 4, 20 + index % 4, 1));
    end
    edge_data();
    start(prog);
    for (int round = 0; round < 8; round++) begin
      longint event_cycle = -1;
      longint start_cycle = env.ctl.cycle;
      int seen_commits = env.sb.commits;
      while (event_cycle < 0 && env.ctl.cycle - start_cycle < STEP_CYCLES) begin
        @(negedge env.ctl.clk);
        if (env.sb.commits != seen_commits && env.sb.last != null && !env.sb.last.intr &&
            env.sb.last.pc == rings[round])
          event_cycle = env.sb.now;
        seen_commits = env.sb.commits;
      end
      if (event_cycle < 0) begin
        env.error("irq_latency_internal: the doorbell store never committed");
        break;
      end
      wait_entry("irq_latency_internal", DOORBELL, round + 1, 500, seen);
      if (!seen) break;
      while (env.sb.irq_log[$].handler_cycle < 0 && env.ctl.cycle - event_cycle < 500)
      @(negedge env.ctl.clk);
      begin
        cas_scoreboard::irq_event_t entry = env.sb.irq_log[$];
        int latency = int'(entry.handler_cycle - event_cycle);
        $display("irq_latency_internal: round %0d, store in cycle %0d, entry +%0d, handler in EX2 +%0d",
                 round, event_cycle, int'(entry.cycle - event_cycle), latency);
        figures.push_back(latency);
        env.expect_equal($sformatf("irq_latency_internal: latency of round %0d", round), latency,
                         INTERNAL_LATENCY_TARGET);
      end
    end
    $display("irq_latency_internal: measured %p, target %0d cycles", figures,
             INTERNAL_LATENCY_TARGET);
    run_to_end(prog, 100000);
  endtask

  // --------------------------------------------------------------------------
  // Random programs with interrupt stimulus
  // --------------------------------------------------------------------------
  task automatic random_irq(int bundles);
    cas_prog prog = gen.program_random_irq(bundles);
    bit done = 0;
    bit reached;
    int channel_state[CHANNELS];
    longint line_drop[16];
    int events = 0;
    cas_fill fill = new(env, seed);
    env.load_random_data(gen);
    fill.dtcm(32'(4 * cas_gen::DATA_WORDS));
    fill.forget(DMA_AREA, DMA_AREA + 32'(32'h400 * CHANNELS));
    fill.forget(DESC_AREA, DESC_AREA + 32'(32'h100 * CHANNELS));
    env.irq_used = 1;
    env.load_program(prog);
    fill.itcm(prog);
    fill.report("random_irq");
    env.sysmem.latency_min = 4;
    env.sysmem.latency_max = 40;
    foreach (channel_state[channel]) channel_state[channel] = 0;
    env.begin_run(prog);
    fork
      begin
        bit left_halt;
        env.wait_stop(50 * bundles + 200000, left_halt);
        done = 1;
        env.end_run(prog, 50 * bundles + 200000, left_halt, reached);
      end
      begin
        while (!done) begin
          int choice = gen.range(0, 99);
          cycles(gen.range(5, 120));
          if (done) break;
          events++;
          for (int line = 0; line < 16; line++) begin
            if (env.model.irq_lines[line] && env.ctl.cycle >= line_drop[line]) env.set_line(line, 0);
          end
          if (choice < 60) begin
            int line = gen.range(0, 15);
            if (!env.model.irq_lines[line]) begin
              env.set_line(line, 1);
              line_drop[line] = env.ctl.cycle + longint'(gen.range(1, 300));
            end
          end else if (choice < 70) begin
            if (!env.sb.irq_armed[DOORBELL] && !env.model.irq_latched[DOORBELL]) host_doorbell();
          end else begin
            int channel = gen.range(0, CHANNELS - 1);
            case (channel_state[channel])
              0: begin
                if (choice < 90 && !env.model.irq_latched[DONE_BASE+channel]) begin
                  dma_done_start(channel);
                  channel_state[channel] = 1;
                end else if (!env.model.irq_latched[ERR_BASE+channel]) begin
                  dma_error_start(channel);
                  channel_state[channel] = 2;
                end
              end
              default: begin
                logic [31:0] status;
                env.host.peek(chan_reg(channel, DMA_STATUS), status);
                if (!status[0]) begin
                  dma_settle(channel, channel_state[channel] == 2);
                  channel_state[channel] = 0;
                end
              end
            endcase
          end
        end
      end
    join
    env.set_lines('0);
    foreach (channel_state[channel]) if (channel_state[channel] != 0) dma_settle(
        channel, channel_state[channel] == 2);
    $display(
        "random_irq: %0d bundles, %0d traps, %0d interrupts, %0d returns, depth %0d at the end, %0d stimulus events",
        env.sb.commits, env.sb.traps, env.sb.irq_log.size(), env.sb.irq_pops,
        env.model.irq_stack.size(), events);
    $display("random_irq: %0d entries judged against the offer of their own cycle",
             env.sb.exact_entries);
    env.checks++;
    if (env.sb.irq_log.size() == 0) env.error("random_irq: no interrupt was taken");
    if (reached) env.compare_state(32'h0, env.model.dtcm_size);
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "irq_sources": irq_sources();
      "irq_priority": irq_priority();
      "irq_nesting": irq_nesting();
      "irq_lines": irq_lines();
      "irq_tail_itcm": irq_tail("irq_tail_itcm", 80, 13);
      "irq_tail_buffer": irq_tail("irq_tail_buffer", 24, 51);
      "irq_refusal": irq_stream("irq_refusal", 0);
      "irq_hold": irq_stream("irq_hold", 1);
      "irq_tvec": irq_tvec();
      "irq_fault": irq_fault();
      "irq_wfi": irq_wfi();
      "irq_wfi_debug": irq_wfi_debug();
      "irq_core_reset": irq_core_reset();
      "irq_latency": irq_latency();
      "random_irq": random_irq(400);
      "irq_user": irq_user();
      "irq_host_page": irq_host_page();
      "irq_clear_race": irq_clear_race();
      "irq_step": irq_step();
      "irq_mpu_hold": irq_mpu_hold();
      "irq_latency_internal": irq_latency_internal();
      default: super.run_test(name, known);
    endcase
  endtask
endclass

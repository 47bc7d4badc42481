// ============================================================================
// cas_tb_env.svh : program runs, debug readback and state compare
// ============================================================================
class cas_env;
  localparam logic [31:0] SYS = cas_pkg::CTRL_BASE;
  localparam logic [31:0] DBG = cas_pkg::CTRL_BASE + 32'h1000;
  localparam logic [31:0] LOOP = cas_pkg::CTRL_BASE + 32'h3000;
  localparam logic [31:0] MPU = cas_pkg::CTRL_BASE + 32'h4000;
  localparam logic [31:0] TRAP = cas_pkg::CTRL_BASE + 32'h5000;
  localparam logic [31:0] IRQ = cas_pkg::CTRL_BASE + 32'h6000;
  localparam int DATA_WORDS = cas_gen::DATA_WORDS;

  virtual cas_tb_ctl_if ctl;
  cas_host              host;
  cas_sysmem            sysmem;
  cas_isa_model         model;
  cas_scoreboard        sb;
  cas_coverage          coverage;
  bit                   build_m;
  int                   seed;
  int                   errors;
  int                   checks;
  longint               run_cycles;
  bit                   dma_used;
  bit                   irq_used;

  function new(virtual cas_tb_ctl_if ctl, virtual cas_tb_axi_if axi, virtual cas_tb_dma_if dma,
               bit build_m, int seed);
    this.ctl     = ctl;
    this.build_m = build_m;
    this.seed    = seed;
    host         = new(axi, seed);
    sysmem       = new(dma, ctl, seed);
    coverage     = new();
    model        = new(build_m);
    sb           = new(model, coverage);
  endfunction

  function void error(string text);
    errors++;
    $display("[ERROR] %s", text);
  endfunction

  function void expect_equal(string what, logic [127:0] seen, logic [127:0] expected);
    checks++;
    if (seen !== expected) error($sformatf("%s: read %0h, model %0h", what, seen, expected));
  endfunction

  function int total_errors();
    return errors + host.errors + sb.errors + sysmem.errors;
  endfunction

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  task automatic block_reset(int cycles = 8);
    @(negedge ctl.clk);
    ctl.rst_n = 1'b0;
    host.vif.idle();
    repeat (cycles) @(negedge ctl.clk);
    ctl.rst_n = 1'b1;
    model.block_reset();
    sb.irq_reset();
    sb.clear();
  endtask

  task automatic core_reset();
    host.poke(SYS + 32'(cas_pkg::SYS_CTRL), 32'd1);
    host.poke(SYS + 32'(cas_pkg::SYS_CTRL), 32'd0);
    model.core_reset();
    sb.irq_reset();
    sb.clear();
  endtask

  // --------------------------------------------------------------------------
  // Interrupt lines, followed by the model
  // --------------------------------------------------------------------------
  function void set_line(int line, bit value);
    if (sb.verbose) $display("%0d line %0d set to %0d", ctl.cycle, line, value);
    ctl.irq[line]         = value;
    model.irq_lines[line] = value;
    sb.line_set(line, value, ctl.cycle);
  endfunction

  function void set_lines(logic [15:0] value);
    ctl.irq         = value;
    model.irq_lines = value;
    foreach (value[line]) sb.line_set(line, value[line], ctl.cycle);
  endfunction

  // --------------------------------------------------------------------------
  // Debug access
  // --------------------------------------------------------------------------
  task automatic reg_read(int class_code, int index, int word, output logic [31:0] value);
    host.poke(DBG + 32'(cas_pkg::DBG_REG_SEL), {
              18'd0, 2'(word), 3'd0, 5'(index), 2'd0, 2'(class_code)});
    host.peek(DBG + 32'(cas_pkg::DBG_REG_DATA), value);
  endtask

  task automatic reg_write(int class_code, int index, int word, logic [31:0] value);
    host.poke(DBG + 32'(cas_pkg::DBG_REG_SEL), {
              18'd0, 2'(word), 3'd0, 5'(index), 2'd0, 2'(class_code)});
    host.poke(DBG + 32'(cas_pkg::DBG_REG_DATA), value);
  endtask

  // Writes to the DTCM through the host, mirrored in the model
  task automatic load_data(logic [31:0] addr, logic [31:0] words[$]);
    host.write_words(addr, words);
    foreach (words[index]) model.set_dtcm_word(addr + 32'(4 * index), words[index]);
  endtask

  // Code outside the block window goes straight into the system memory model
  task automatic load_program(cas_prog prog);
    if (prog.base >= cas_pkg::WIN_SIZE) begin
      foreach (prog.words[index]) begin
        logic [31:0] addr = prog.base + 32'(4 * index);
        sysmem.write64(addr & ~32'h7, {prog.words[index], prog.words[index]},
                       addr[2] ? 8'hF0 : 8'h0F);
      end
    end else begin
      host.write_words(prog.base, prog.words);
    end
    model.load_program(prog);
  endtask

  // Refills use the system master, so its idle check is off from then on
  task automatic icache_enable(bit enable);
    host.poke(SYS + 32'(cas_pkg::SYS_ICACHE_CTRL), 32'(enable));
    model.icache_enable = enable;
    if (enable) dma_used = 1;
  endtask

  task automatic load_random_data(cas_gen gen);
    logic [31:0] words[$];
    foreach (gen.dtcm_words[index]) words.push_back(gen.dtcm_words[index]);
    load_data(32'h0, words);
  endtask

  // --------------------------------------------------------------------------
  // Run a program from its base to the label "end"
  // --------------------------------------------------------------------------
  // Returns 1 when the core stopped where the model did. The core halts on a
  // breakpoint at the end bundle, or stops in the fault state.
  task automatic begin_run(cas_prog prog);
    logic [31:0] end_pc = prog.addr_of("end");
    model.start_pc = prog.base;
    model.pc       = prog.base;
    host.poke(SYS + 32'(cas_pkg::SYS_START_PC), prog.base);
    host.poke(DBG + 32'(cas_pkg::DBG_PC), prog.base);
    host.poke(DBG + 32'(cas_pkg::DBG_BP_ADDR), end_pc);
    host.poke(DBG + 32'(cas_pkg::DBG_BP_CTRL), 32'd1);
    sb.clear();
    sb.model   = model;
    sb.stop_pc = end_pc;
    sb.armed   = 1;
    host.poke(DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
  endtask

  // Waits until the core has left the halted state and is back in it, or
  // has stopped on a double fault
  task automatic wait_stop(int max_cycles, output bit left_halt);
    longint start_cycle = ctl.cycle;
    left_halt = 0;
    while (ctl.cycle - start_cycle < max_cycles) begin
      @(negedge ctl.clk);
      if (!ctl.halted) left_halt = 1;
      if (left_halt && ctl.halted) break;
      if (ctl.fault) break;
    end
    run_cycles = ctl.cycle - start_cycle;
  endtask

  task automatic run(cas_prog prog, int max_cycles, output bit reached);
    bit left_halt;
    begin_run(prog);
    wait_stop(max_cycles, left_halt);
    end_run(prog, max_cycles, left_halt, reached);
  endtask

  // Judges where the core stopped
  task automatic end_run(cas_prog prog, int max_cycles, bit left_halt, output bit reached);
    logic [31:0] end_pc = prog.addr_of("end");
    reached = 0;
    repeat (8) @(negedge ctl.clk);
    sb.armed = 0;
`ifdef CAS_TB_GATE
    // No commit trace from a netlist: the model runs to the end bundle here,
    // and the state read back through the debug port is compared with it.
    for (int steps = 0; steps < max_cycles && !model.stopped && model.pc !== end_pc; steps++) begin
      void'(model.step());
    end
`endif
    if (!left_halt && !ctl.fault) begin
      error("the core never left the halted state after RESUME");
      return;
    end
    if (!ctl.halted && !ctl.fault) begin
      error($sformatf(
            "cycle watchdog: program still running after %0d cycles at bundle %0d",
            max_cycles,
            sb.commits
            ));
      return;
    end
    if (ctl.fault) begin
      checks++;
      if (!model.stopped) begin
        // The double-faulting bundle may be left out of the trace
        cas_commit rec = model.step();
        if (rec == null || !rec.double_fault) begin
          error("the core stopped in the fault state where the model did not");
          return;
        end
      end
      expect_equal("fault_addr pin", ctl.fault_addr, model.fault_addr);
      expect_equal("fault_synd pin", ctl.fault_synd, model.fault_synd);
      reached = 1;
      return;
    end
    checks++;
    if (model.pc !== end_pc) begin
      error($sformatf(
            "core halted while the model is at %08h, not at the end %08h", model.pc, end_pc));
      return;
    end
    reached = 1;
  endtask

  // --------------------------------------------------------------------------
  // Architectural state against the model
  // --------------------------------------------------------------------------
  task automatic compare_state(logic [31:0] dtcm_low = 32'h0,
                               logic [31:0] dtcm_high = 32'(4 * DATA_WORDS), bit with_dtcm = 1);
    logic [31:0] value;
    logic [31:0] words [$];
    sb.drain();
    for (int index = 0; index < 32; index++) begin
      reg_read(0, index, 0, value);
      expect_equal($sformatf("r%0d", index), value, model.r[index]);
    end
    for (int index = 0; index < 32; index++) begin
      for (int word = 0; word < 4; word++) begin
        reg_read(1, index, word, value);
        expect_equal($sformatf("v%0d word %0d", index, word), value, model.v[index][32*word+:32]);
      end
    end
    for (int index = 0; index < 8; index++) begin
      reg_read(2, index, 0, value);
      expect_equal($sformatf("p%0d", index), value, {24'd0, model.pred_value(index)});
    end
    reg_read(3, int'(cas_pkg::CSR_STICKY), 0, value);
    expect_equal("STICKY", value, {27'd0, model.sticky});
    if (!model.stopped) begin
      host.peek(DBG + 32'(cas_pkg::DBG_PC), value);
      expect_equal("DBG_PC", value, model.pc);
    end

    // Trap and loop pages
    host.peek(TRAP + 32'(cas_pkg::TRAP_EPC), value);
    expect_equal("TRAP_EPC", value, model.epc);
    host.peek(TRAP + 32'(cas_pkg::TRAP_CAUSE), value);
    expect_equal("TRAP_CAUSE", value, model.cause_reg);
    host.peek(TRAP + 32'(cas_pkg::TRAP_TVAL), value);
    expect_equal("TRAP_TVAL", value, model.tval);
    host.peek(TRAP + 32'(cas_pkg::TRAP_STATUS), value);
    expect_equal("TRAP_STATUS", value, model.status_value());
    host.peek(TRAP + 32'(cas_pkg::TRAP_TVEC), value);
    expect_equal("TRAP_TVEC", value, model.tvec);
    host.peek(TRAP + 32'(cas_pkg::TRAP_DOMAIN), value);
    expect_equal("TRAP_DOMAIN", value, {29'd0, model.domain});
    host.peek(TRAP + 32'(cas_pkg::TRAP_SCRATCH), value);
    expect_equal("TRAP_SCRATCH", value, model.scratch);
    for (int loop = 0; loop < 2; loop++) begin
      logic [31:0] base = LOOP + 32'(16 * loop);
      host.peek(base + 32'(cas_pkg::LOOP_START), value);
      expect_equal($sformatf("LOOP%0d_START", loop), value, model.loop_start[loop]);
      host.peek(base + 32'(cas_pkg::LOOP_END), value);
      expect_equal($sformatf("LOOP%0d_END", loop), value, model.loop_end[loop]);
      host.peek(base + 32'(cas_pkg::LOOP_COUNT), value);
      expect_equal($sformatf("LOOP%0d_COUNT", loop), value, model.loop_count[loop]);
      host.peek(base + 32'(cas_pkg::LOOP_MODE), value);
      expect_equal($sformatf("LOOP%0d_MODE", loop), value, {
                   30'd0, model.loop_elem[loop], model.loop_active[loop]});
    end
    host.peek(MPU + 32'(cas_pkg::MPU_CTRL), value);
    expect_equal("MPU_CTRL", value, model.mpu_ctrl);
    if (irq_used) compare_irq();
    if (model.stopped) begin
      host.peek(SYS + 32'(cas_pkg::SYS_FAULT_ADDR), value);
      expect_equal("SYS_FAULT_ADDR", value, model.fault_addr);
      host.peek(SYS + 32'(cas_pkg::SYS_FAULT_SYND), value);
      expect_equal("SYS_FAULT_SYND", value, model.fault_synd);
    end

    // DTCM, the data area and every byte the model wrote outside it
    if (!with_dtcm) return;
    host.read_words(dtcm_low, int'((dtcm_high - dtcm_low) >> 2), words);
    foreach (words[index]) begin
      logic [31:0] addr = dtcm_low + 32'(4 * index);
      if (model.word_known(addr))
        expect_equal($sformatf("DTCM %08h", addr), words[index], model.get_dtcm_word(addr));
    end
    for (logic [31:0] addr = 0; addr < model.dtcm_size; addr += 4) begin
      if ((addr < dtcm_low || addr >= dtcm_high) &&
          (model.dtcm_touched[addr] || model.dtcm_touched[addr+1] || model.dtcm_touched[addr+2] ||
           model.dtcm_touched[addr+3])) begin
        host.peek(addr, value);
        expect_equal($sformatf("DTCM %08h", addr), value, model.get_dtcm_word(addr));
      end
    end
  endtask

  // The IRQ page. Pending bits are compared only once no event is armed.
  task automatic compare_irq();
    logic [31:0] value;
    if (sb.irq_armed == 0) begin
      host.peek(IRQ + 32'(cas_pkg::IRQ_PENDING), value);
      expect_equal("IRQ_PENDING", value, {7'd0, model.irq_pending()});
    end
    host.peek(IRQ + 32'(cas_pkg::IRQ_ENABLE), value);
    expect_equal("IRQ_ENABLE", value, {7'd0, model.irq_enable});
    host.peek(IRQ + 32'(cas_pkg::IRQ_LEVEL), value);
    expect_equal("IRQ_LEVEL", value, model.irq_level_value());
    host.peek(IRQ + 32'(cas_pkg::IRQ_ACTIVE), value);
    expect_equal("IRQ_ACTIVE", value, model.irq_active());
    for (int index = 0; index < 4; index++) begin
      host.peek(IRQ + 32'(cas_pkg::IRQ_PRIO) + 32'(4 * index), value);
      expect_equal($sformatf("IRQ_PRIO[%0d]", index), value, model.irq_prio[index]);
    end
  endtask

  // Load, run and compare in one step
  task automatic run_and_compare(cas_prog prog, int max_cycles = 200000);
    bit reached;
    load_program(prog);
    run(prog, max_cycles, reached);
    if (reached) compare_state();
  endtask
endclass

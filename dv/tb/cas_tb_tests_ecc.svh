// ============================================================================
// cas_tb_tests_ecc.svh : DTCM error correction at the ports
// ============================================================================
// The directed runs leave the scoreboard off and take their expected values
// from the interface specification (section 9) and the Instruction Set
// (section 9.7), with the code of cas_ecc_ref_pkg. The model run at the end
// keeps the scoreboard on: the ISA model holds a code word for every half
// and predicts the data, the DATA_ERROR entries and their TVAL.
class cas_ecc_tests extends cas_refusal_tests;
  localparam logic [31:0] AREA = 32'h0000_3000;
  localparam int AREA_WORDS = 64;
  localparam logic [31:0] LOG_AREA = 32'h0000_3800;
  localparam int REQ_HOST = 3;
  localparam int REQ_LS0 = 0;
  localparam int REQ_LS1 = 1;
  localparam int WINDOW = 10;
  localparam int TRAILER = 16;
  localparam logic [31:0] TVEC_PLACEHOLDER = cas_pkg::ITCM_BASE + 32'h4;

  logic [31:0] stored[int];

  // Single-bit flips under traffic, at most one in each half
  bit          flip_stop;
  bit          flip_done;
  int          flips_made;
  int unsigned flip_state;
  bit          flipped[int];
  logic [31:0] flipped_halves[$];

  function new(cas_env env, int seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Register and memory helpers
  // --------------------------------------------------------------------------
  task automatic sys_expect(logic [11:0] offset, logic [31:0] expected, string what);
    logic [31:0] value;
    env.host.peek(env.SYS + 32'(offset), value);
    env.expect_equal(what, value, expected);
  endtask

  task automatic expect_read(logic [31:0] addr, logic [31:0] data, logic [1:0] resp, string what);
    logic [31:0] value;
    logic [ 1:0] seen;
    env.host.read32(addr, value, seen);
    env.expect_equal(what, {seen, value}, {resp, data});
  endtask

  task automatic expect_log(logic [31:0] addr, bit uncorrectable, int requester,
                            logic [38:0] flips, string what);
    sys_expect(cas_pkg::SYS_ECC_ADDR, addr, {what, ": ECC_ADDR"});
    sys_expect(cas_pkg::SYS_ECC_INFO, {15'd0, uncorrectable, 6'd0, 2'(requester), 1'b0,
                                       cas_ecc_ref_pkg::ecc_syndrome(flips)}, {what, ": ECC_INFO"});
  endtask

  function logic [38:0] two_flips();
    logic [38:0] flips = '0;
    int first = gen.range(0, 38);
    int second = (first + gen.range(1, 38)) % 39;
    flips[first]  = 1'b1;
    flips[second] = 1'b1;
    return flips;
  endfunction

  // Whole writes of the area with the check off, then the check on
  task automatic ecc_setup();
    logic [31:0] words[$];
    for (int index = 0; index < AREA_WORDS; index++) begin
      logic [31:0] word = env.host.next();
      words.push_back(word);
      stored[index] = word;
    end
    env.host.write_words(AREA, words);
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);
  endtask

  // One word written by the host with flips injected
  task automatic plant(int index, logic [38:0] flips, output logic [31:0] word);
    word = env.host.next();
    arm(REQ_HOST, flips);
    env.host.poke(AREA + 32'(4 * index), word);
    stored[index] = word ^ flips[31:0];
  endtask

  // --------------------------------------------------------------------------
  // Host port
  // --------------------------------------------------------------------------
  task automatic ecc_host();
    logic [38:0] flips;
    logic [38:0] bad_flips;
    logic [31:0] word;
    logic [31:0] value;
    logic [31:0] data[$];
    logic [3:0] strobes[$];
    logic [1:0] resp;

    ecc_setup();
    sys_expect(cas_pkg::SYS_ECC_STATUS, 32'h0, "ECC_STATUS after whole writes");

    // A corrected half is returned corrected, logged, counted and repaired
    flips = one_flip();
    plant(2, flips, word);
    expect_read(AREA + 32'd8, word, RESP_OKAY, "corrected host read");
    sys_expect(cas_pkg::SYS_ECC_STATUS, 32'h1, "ECC_STATUS after a corrected read");
    sys_expect(cas_pkg::SYS_ECC_COUNT, 32'h1, "ECC_COUNT after a corrected read");
    expect_log(AREA + 32'd8, 1'b0, REQ_HOST, flips, "corrected host read");
    env.host.peek(env.SYS + 32'(cas_pkg::SYS_HIRQ_STATUS), value);
    env.expect_equal("SYS_HIRQ_STATUS ECC bits", value[13:12], 2'b01);
    env.host.peek(env.IRQ + 32'(cas_pkg::IRQ_PENDING), value);
    env.expect_equal("IRQ_PENDING ECC source", value[cas_pkg::IRQ_ECC], 1'b1);
    repeat (20) @(negedge env.ctl.clk);
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
    expect_read(AREA + 32'd8, word, RESP_OKAY, "stored bits after the write-back");
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);
    expect_read(AREA + 32'd8, word, RESP_OKAY, "read after the write-back");
    sys_expect(cas_pkg::SYS_ECC_COUNT, 32'h1, "ECC_COUNT after a clean read");

    // An uncorrectable half answers SLVERR with the stored bits and wins the log
    bad_flips = two_flips();
    plant(4, bad_flips, word);
    expect_read(AREA + 32'd16, stored[4], RESP_SLVERR, "uncorrectable host read");
    sys_expect(cas_pkg::SYS_ECC_STATUS, 32'h3, "ECC_STATUS after an uncorrectable read");
    expect_log(AREA + 32'd16, 1'b1, REQ_HOST, bad_flips, "uncorrectable host read");

    // A byte write into it is refused and leaves it as it is
    data.push_back(32'h0000_00A5);
    strobes.push_back(4'h1);
    env.host.write_burst(AREA + 32'd16, data, strobes, resp);
    env.expect_equal("byte write over an uncorrectable half", resp, RESP_SLVERR);
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
    expect_read(AREA + 32'd16, stored[4], RESP_OKAY, "stored bits after the refused byte write");
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);

    // A corrected error does not replace the logged uncorrectable one
    flips = one_flip();
    plant(6, flips, word);
    expect_read(AREA + 32'd24, word, RESP_OKAY, "corrected read behind an uncorrectable one");
    expect_log(AREA + 32'd16, 1'b1, REQ_HOST, bad_flips, "log kept over a corrected error");

    // Clear, then the next error is logged
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    sys_write(cas_pkg::SYS_ECC_COUNT, 32'h0);
    sys_expect(cas_pkg::SYS_ECC_STATUS, 32'h0, "ECC_STATUS after W1C");
    sys_expect(cas_pkg::SYS_ECC_COUNT, 32'h0, "ECC_COUNT after its clear");
    env.host.peek(env.IRQ + 32'(cas_pkg::IRQ_PENDING), value);
    env.expect_equal("IRQ_PENDING ECC source after W1C", value[cas_pkg::IRQ_ECC], 1'b0);
    flips = one_flip();
    plant(8, flips, word);
    expect_read(AREA + 32'd32, word, RESP_OKAY, "corrected read after the clear");
    expect_log(AREA + 32'd32, 1'b0, REQ_HOST, flips, "log after the clear");

    // A whole write repairs the uncorrectable half
    word = env.host.next();
    env.host.poke(AREA + 32'd16, word);
    stored[4] = word;
    expect_read(AREA + 32'd16, word, RESP_OKAY, "read after a whole write");
    sys_expect(cas_pkg::SYS_ECC_STATUS, 32'h1, "ECC_STATUS after the repaired read");

    // A byte write into a corrected half merges the corrected bytes
    flips = one_flip();
    plant(10, flips, word);
    data = '{32'h0000_5A00};
    strobes = '{4'h2};
    env.host.write_burst(AREA + 32'd40, data, strobes, resp);
    env.expect_equal("byte write over a corrected half", resp, RESP_OKAY);
    expect_read(AREA + 32'd40, {word[31:16], 8'h5A, word[7:0]}, RESP_OKAY,
                "merged byte over a corrected half");

    // Injection into the check bits alone
    flips = '0;
    flips[32+gen.range(0, 6)] = 1'b1;
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    plant(12, flips, word);
    expect_read(AREA + 32'd48, word, RESP_OKAY, "read with a flipped check bit");
    expect_log(AREA + 32'd48, 1'b0, REQ_HOST, flips, "flipped check bit");
    sys_expect(cas_pkg::SYS_ECC_INJ_CTRL, {15'd0, 1'b0, 6'd0, 2'(REQ_HOST), 1'b0, flips[38:32]},
               "ECC_INJ_CTRL after its use");

    // Stored bits pass with the check off
    bad_flips = two_flips();
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
    plant(14, bad_flips, word);
    expect_read(AREA + 32'd56, stored[14], RESP_OKAY, "stored bits with the check off");
    sys_expect(cas_pkg::SYS_ECC_STATUS, 32'h0, "ECC_STATUS with the check off");

    // The firmware's settings are locked against the host
    env.host.poke(env.MPU + 32'(cas_pkg::MPU_CTRL), 32'h2);
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1, RESP_SLVERR);
    sys_write(cas_pkg::SYS_ECC_INJ_DATA, 32'h1, RESP_SLVERR);
    sys_write(cas_pkg::SYS_ECC_INJ_CTRL, 32'h0001_0000, RESP_SLVERR);
    sys_expect(cas_pkg::SYS_ECC_CTRL, 32'h0, "ECC_CTRL after a locked write");
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    sys_write(cas_pkg::SYS_ECC_ADDR, 32'h0, RESP_SLVERR);

    // A block reset clears the registers and leaves the memory
    env.block_reset();
    expect_ecc_reset("after a block reset");
    expect_read(AREA + 32'd56, stored[14], RESP_OKAY, "memory after a block reset");
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);
    expect_read(AREA + 32'd56, stored[14], RESP_SLVERR, "uncorrectable half after a block reset");
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // Register reset values
  // --------------------------------------------------------------------------
  // Every error register reads 0 after a block reset (Interface Specification,
  // section 4.1), the log included: before any error is logged, a reader sees
  // UNCORRECTABLE, REQUESTER, SYNDROME and ADDR at 0.
  task automatic expect_ecc_reset(string when);
    logic [11:0] offsets[7] = '{
        cas_pkg::SYS_ECC_CTRL,
        cas_pkg::SYS_ECC_STATUS,
        cas_pkg::SYS_ECC_COUNT,
        cas_pkg::SYS_ECC_ADDR,
        cas_pkg::SYS_ECC_INFO,
        cas_pkg::SYS_ECC_INJ_DATA,
        cas_pkg::SYS_ECC_INJ_CTRL
    };
    string names[7] = '{"CTRL", "STATUS", "COUNT", "ADDR", "INFO", "INJ_DATA", "INJ_CTRL"};
    foreach (offsets[index]) begin
      sys_expect(offsets[index], 32'h0, $sformatf("%s: ECC_%s", when, names[index]));
    end
  endtask

  // The registers are read first as the run comes out of its first reset,
  // then moved away from their reset values in every field and read again
  // after a block reset. The log then holds an uncorrectable error of the
  // host, which is not the reset value of any of its fields, and the
  // injection is armed for LS1, which makes no write while the core is halted.
  task automatic ecc_registers();
    logic [38:0] flips;
    logic [38:0] bad_flips;
    logic [38:0] armed;
    logic [31:0] word;

    expect_ecc_reset("first reset");

    ecc_setup();
    flips = one_flip();
    plant(2, flips, word);
    expect_read(AREA + 32'd8, word, RESP_OKAY, "corrected host read");
    bad_flips = two_flips();
    plant(5, bad_flips, word);
    expect_read(AREA + 32'd20, stored[5], RESP_SLVERR, "uncorrectable host read");
    armed = '0;
    armed[gen.range(0, 31)] = 1'b1;
    armed[32+gen.range(0, 6)] = 1'b1;
    arm(REQ_LS1, armed);

    sys_expect(cas_pkg::SYS_ECC_CTRL, 32'h1, "before the block reset: ECC_CTRL");
    sys_expect(cas_pkg::SYS_ECC_STATUS, 32'h3, "before the block reset: ECC_STATUS");
    sys_expect(cas_pkg::SYS_ECC_COUNT, 32'h1, "before the block reset: ECC_COUNT");
    expect_log(AREA + 32'd20, 1'b1, REQ_HOST, bad_flips, "before the block reset");
    sys_expect(cas_pkg::SYS_ECC_INJ_DATA, armed[31:0], "before the block reset: ECC_INJ_DATA");
    sys_expect(cas_pkg::SYS_ECC_INJ_CTRL, {15'd0, 1'b1, 6'd0, 2'(REQ_LS1), 1'b0, armed[38:32]},
               "before the block reset: ECC_INJ_CTRL");

    env.block_reset();
    expect_ecc_reset("block reset");

    // The log takes a corrected error as its first one after the reset
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);
    flips = one_flip();
    plant(7, flips, word);
    expect_read(AREA + 32'd28, word, RESP_OKAY, "corrected read after the block reset");
    expect_log(AREA + 32'd28, 1'b0, REQ_HOST, flips, "after the block reset");
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // Core loads and stores
  // --------------------------------------------------------------------------
  // The program sets TVEC to the end bundle, where the breakpoint halts the
  // core, and counts the younger bundles that commit after the access in r5.
  function cas_prog error_program(logic [31:0] word_addr, bit ie, string access);
    cas_prog prog = new();
    prog.li(1, word_addr);
    prog.li(5, 32'h0);
    set_tvec(prog);
    set_status(prog, ie ? 1 : 0);
    prog.li(7, 32'h0000_00C3);
    prog.li(9, 32'h0000_00FE);
    prog.one(cas_enc::pmov(1, 9));
    prog.label("access");
    case (access)
      "LW":  prog.one(cas_enc::m_imm("LW", 6, 1, 0));
      "SB":  prog.one(cas_enc::m_imm("SB", 7, 1, 0));
      "VLD": prog.one(cas_enc::m_imm("VLD", 8, 1, 0));
      "VST": prog.one(cas_enc::m_imm("VST", 8, 1, 0));
      "VST_MASKED": prog.one(cas_enc::m_imm("VST", 8, 1, 0, 1));
      default: prog.one(cas_enc::nop());
    endcase
    prog.label("trailer");
    for (int index = 0; index < TRAILER; index++) prog.one(cas_enc::i("ADDI", 5, 5, 1));
    finish(prog);
    return prog;
  endfunction

  // TVEC is written from a placeholder that the program's end bundle
  // replaces once it is placed. The placeholder takes the two words that any
  // ITCM address takes.
  function void set_tvec(cas_prog prog);
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.label("tvec_value");
    prog.li(R_SCRATCH, TVEC_PLACEHOLDER);
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
  endfunction

  // Leaves R_ADDR at TRAP_STATUS
  function void set_status(cas_prog prog, int value);
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_STATUS));
    prog.one(cas_enc::u("MOVI", R_SCRATCH, value));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
  endfunction

  // The constant loaded at a label becomes an address known only later
  function void patch_li(cas_prog prog, string name, logic [31:0] value);
    int index = int'((prog.addr_of(name) - prog.base) >> 2);
    cas_prog load = new();
    load.li(R_SCRATCH, value);
    foreach (load.words[word]) prog.words[index+word] = load.words[word];
  endfunction

  function void point_tvec(cas_prog prog);
    patch_li(prog, "tvec_value", prog.addr_of("end"));
  endfunction

  // Runs to the breakpoint or the fault state with the scoreboard off
  task automatic start_free(cas_prog prog);
    env.host.write_words(prog.base, prog.words);
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_START_PC), prog.base);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_PC), prog.base);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_ADDR), prog.addr_of("end"));
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL), 32'd1);
    env.host.poke(env.TRAP + 32'(cas_pkg::TRAP_CAUSE), 32'h0);
    env.sb.armed = 0;
    env.sb.quiet = 1;
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
  endtask

  task automatic run_free(cas_prog prog, output bit reached);
    bit left_halt;
    start_free(prog);
    env.wait_stop(20000, left_halt);
    repeat (8) @(negedge env.ctl.clk);
    env.sb.quiet = 0;
    reached = left_halt && (env.ctl.halted || env.ctl.fault);
    if (!reached) env.error("cycle watchdog: the ECC program did not stop");
  endtask

  task automatic trap_regs(output logic [31:0] epc, output logic [31:0] cause,
                           output logic [31:0] tval, output logic [31:0] status);
    env.host.peek(env.TRAP + 32'(cas_pkg::TRAP_EPC), epc);
    env.host.peek(env.TRAP + 32'(cas_pkg::TRAP_CAUSE), cause);
    env.host.peek(env.TRAP + 32'(cas_pkg::TRAP_TVAL), tval);
    env.host.peek(env.TRAP + 32'(cas_pkg::TRAP_STATUS), status);
  endtask

  // A DATA_ERROR replaces a bundle of the trailer, and r5 counts the trailer
  // bundles that committed before it
  task automatic expect_data_error(cas_prog prog, logic [31:0] tval_expected, string what);
    logic [31:0] epc;
    logic [31:0] cause;
    logic [31:0] tval;
    logic [31:0] status;
    logic [31:0] count;
    logic [31:0] trailer = prog.addr_of("trailer");
    trap_regs(epc, cause, tval, status);
    env.reg_read(0, 5, 0, count);
    env.expect_equal({what, ": TRAP_CAUSE"}, cause, 32'(cas_pkg::CAUSE_DATA_ERROR));
    env.expect_equal({what, ": TRAP_TVAL"}, tval, tval_expected);
    env.expect_equal({what, ": EPC against the committed trailer"}, epc, trailer + 4 * count);
    env.expect_equal({what, ": STATUS.IE and PIE"}, status[1:0], 2'b10);
    env.checks++;
    if (count > WINDOW) begin
      env.error($sformatf("%s: %0d younger bundles committed before DATA_ERROR, bound %0d", what,
                          count, WINDOW));
    end
    $display("%s: DATA_ERROR after %0d younger bundles", what, count);
  endtask

  task automatic ecc_core();
    logic [38:0] flips;
    logic [31:0] word;
    logic [31:0] value;
    logic [31:0] cause;
    logic [31:0] epc;
    logic [31:0] tval;
    logic [31:0] status;
    cas_prog     prog;
    bit          reached;

    ecc_setup();

    // Corrected load: the data is corrected and nothing is taken
    flips = one_flip();
    plant(1, flips, word);
    prog = error_program(AREA + 32'd4, 1'b1, "LW");
    point_tvec(prog);
    run_free(prog, reached);
    env.reg_read(0, 6, 0, value);
    env.expect_equal("corrected LW destination", value, word);
    env.reg_read(0, 5, 0, value);
    env.expect_equal("corrected LW runs the whole trailer", value, 32'(TRAILER));
    trap_regs(epc, cause, tval, status);
    env.expect_equal("corrected LW takes no trap", cause, 32'h0);
    expect_log(AREA + 32'd4, 1'b0, REQ_LS0, flips, "corrected LW");

    // Uncorrectable load: the destination holds the stored bits
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    flips = two_flips();
    plant(3, flips, word);
    prog = error_program(AREA + 32'd12, 1'b1, "LW");
    point_tvec(prog);
    run_free(prog, reached);
    env.reg_read(0, 6, 0, value);
    env.expect_equal("uncorrectable LW destination", value, stored[3]);
    expect_data_error(prog, AREA + 32'd12, "uncorrectable LW");
    expect_log(AREA + 32'd12, 1'b1, REQ_LS0, flips, "uncorrectable LW");

    // Uncorrectable old half of a byte store: the half is not written
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    flips = two_flips();
    plant(5, flips, word);
    prog = error_program(AREA + 32'd20, 1'b1, "SB");
    point_tvec(prog);
    run_free(prog, reached);
    expect_data_error(prog, AREA + 32'd20, "uncorrectable SB");
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
    expect_read(AREA + 32'd20, stored[5], RESP_OKAY, "half left by the refused SB");
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);

    // A vector load whose unused half is bad stays silent, and one whose
    // used half is bad reports that half
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    flips = two_flips();
    plant(32, flips, word);
    prog = error_program(AREA + 32'd132, 1'b1, "VLD");
    point_tvec(prog);
    run_free(prog, reached);
    trap_regs(epc, cause, tval, status);
    env.expect_equal("VLD beside a bad half takes no trap", cause, 32'h0);
    sys_expect(cas_pkg::SYS_ECC_STATUS, 32'h0, "ECC_STATUS for a half the VLD does not use");
    prog = error_program(AREA + 32'd130, 1'b1, "VLD");
    point_tvec(prog);
    run_free(prog, reached);
    expect_data_error(prog, AREA + 32'd128, "unaligned VLD over a bad half");

    // A merged LS0 load and LS1 store of one bank word: the corrected load
    // half, which the merge does not write, is written back
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    flips = one_flip();
    plant(22, flips, word);
    prog = new();
    prog.li(1, AREA + 32'd88);
    prog.li(2, AREA + 32'd92);
    prog.li(7, 32'h1234_5678);
    prog.add(cas_enc::m_imm("LW", 6, 1, 0));
    prog.add(cas_enc::m_imm("SW", 7, 2, 0));
    prog.stop();
    for (int index = 0; index < 8; index++) prog.one(cas_enc::i("ADDI", 5, 5, 1));
    finish(prog);
    run_free(prog, reached);
    env.reg_read(0, 6, 0, value);
    env.expect_equal("merged request: corrected load half", value, word);
    expect_log(AREA + 32'd88, 1'b0, REQ_LS0, flips, "merged request");
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
    expect_read(AREA + 32'd88, word, RESP_OKAY, "merged request: load half written back");
    expect_read(AREA + 32'd92, 32'h1234_5678, RESP_OKAY, "merged request: store half");
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);

    // A core store with the injection armed for LS0 stores the flips
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    flips = two_flips();
    arm(REQ_LS0, flips);
    prog = new();
    prog.li(1, AREA + 32'd96);
    prog.li(7, 32'hCAFE_0042);
    prog.one(cas_enc::m_imm("SW", 7, 1, 0));
    for (int index = 0; index < 4; index++) prog.one(cas_enc::i("ADDI", 5, 5, 1));
    finish(prog);
    run_free(prog, reached);
    expect_read(AREA + 32'd96, 32'hCAFE_0042 ^ flips[31:0], RESP_SLVERR,
                "read of a core store with injected flips");
    sys_expect(cas_pkg::SYS_ECC_INJ_CTRL, {15'd0, 1'b0, 6'd0, 2'(REQ_LS0), 1'b0, flips[38:32]},
               "ECC_INJ_CTRL after the core store");

    // A merged LS0 load and LS1 byte store that both meet a bad half of one
    // bank word are one request, so TVAL is its lower half, the store's,
    // although the load is LS0's. The store's half is left as it was.
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    flips = two_flips();
    plant(40, flips, word);
    plant(41, two_flips(), word);
    prog = new();
    prog.li(1, AREA + 32'd164);
    prog.li(2, AREA + 32'd160);
    prog.li(5, 32'h0);
    set_tvec(prog);
    set_status(prog, 1);
    prog.li(7, 32'h0000_00C3);
    prog.add(cas_enc::m_imm("LW", 6, 1, 0));
    prog.add(cas_enc::m_imm("SB", 7, 2, 0));
    prog.stop();
    prog.label("trailer");
    for (int index = 0; index < TRAILER; index++) prog.one(cas_enc::i("ADDI", 5, 5, 1));
    finish(prog);
    point_tvec(prog);
    run_free(prog, reached);
    expect_data_error(prog, AREA + 32'd160, "merged request over two bad halves");
    expect_log(AREA + 32'd160, 1'b1, REQ_LS0, flips, "merged request over two bad halves");
    env.reg_read(0, 6, 0, value);
    env.expect_equal("merged request: stored bits in the load destination", value, stored[41]);
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
    expect_read(AREA + 32'd160, stored[40], RESP_OKAY, "merged request: store half left");
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);

    // With STATUS.IE at 0 the error is a double fault
    flips = two_flips();
    plant(7, flips, word);
    prog = error_program(AREA + 32'd28, 1'b0, "LW");
    point_tvec(prog);
    run_free(prog, reached);
    env.checks++;
    if (!env.ctl.fault) env.error("an uncorrectable load with IE at 0 did not stop the core");
    env.expect_equal("fault_synd on a DATA_ERROR double fault", {env.ctl.fault_synd[31],
                     env.ctl.fault_synd[4:0]}, {1'b1, 5'(cas_pkg::CAUSE_DATA_ERROR)});
    env.block_reset();
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // DATA_ERROR against TRAP and WFI
  // --------------------------------------------------------------------------
  // A TRAP in the bundle of the access clears IE, so the error waits for the
  // RETT and is taken at the first bundle after it. The handler logs every
  // cause and returns unless the cause is DATA_ERROR.
  task automatic ecc_trap_wfi();
    logic [38:0] flips;
    logic [31:0] word;
    logic [31:0] value;
    logic [31:0] epc;
    logic [31:0] cause;
    logic [31:0] tval;
    logic [31:0] status;
    cas_prog     prog;
    bit          reached;
    logic [31:0] resume;

    ecc_setup();
    flips = two_flips();
    plant(9, flips, word);

    prog = new();
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();
    prog.label("handler");
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_CAUSE));
    prog.one(cas_enc::m_imm("LW", 20, R_ADDR, 0));
    prog.one(cas_enc::m_imm("SW", 20, 21, 0));
    prog.one(cas_enc::i("ADDI", 21, 21, 4));
    prog.one(cas_enc::u("MOVI", 22, int'(cas_pkg::CAUSE_DATA_ERROR)));
    prog.add_ref(cas_enc::b("BEQ", 20, 22, 0), "end", FIX_B);
    prog.stop();
    prog.one(cas_enc::rett());
    prog.label("start");
    prog.li(21, LOG_AREA);
    prog.li(1, AREA + 32'd36);
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_TVEC));
    prog.li(R_SCRATCH, prog.addr_of("handler"));
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    set_status(prog, 1);
    prog.add(cas_enc::m_imm("LW", 6, 1, 0));
    prog.add(cas_enc::trap(5));
    prog.stop();
    prog.label("after_trap");
    for (int index = 0; index < 4; index++) prog.one(cas_enc::i("ADDI", 5, 5, 1));
    finish(prog);

    run_free(prog, reached);
    trap_regs(epc, cause, tval, status);
    env.expect_equal("DATA_ERROR after TRAP and RETT: TRAP_CAUSE", cause,
                     32'(cas_pkg::CAUSE_DATA_ERROR));
    env.expect_equal("DATA_ERROR after TRAP and RETT: EPC", epc, prog.addr_of("after_trap"));
    env.expect_equal("DATA_ERROR after TRAP and RETT: TVAL", tval, AREA + 32'd36);
    env.host.peek(LOG_AREA, value);
    env.expect_equal("first cause logged by the handler", value, 32'(cas_pkg::CAUSE_TRAP));
    env.host.peek(LOG_AREA + 32'd4, value);
    env.expect_equal("second cause logged by the handler", value, 32'(cas_pkg::CAUSE_DATA_ERROR));

    // An uncorrectable load followed by WFI with IE at 1 ends the wait
    flips = two_flips();
    plant(11, flips, word);
    prog = new();
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();
    prog.label("start");
    prog.li(1, AREA + 32'd44);
    set_tvec(prog);
    set_status(prog, 1);
    prog.one(cas_enc::m_imm("LW", 6, 1, 0));
    prog.one(cas_enc::wfi());
    prog.label("after_wfi");
    for (int index = 0; index < 4; index++) prog.one(cas_enc::i("ADDI", 5, 5, 1));
    finish(prog);
    point_tvec(prog);
    run_free(prog, reached);
    trap_regs(epc, cause, tval, status);
    env.expect_equal("DATA_ERROR ends WFI: TRAP_CAUSE", cause, 32'(cas_pkg::CAUSE_DATA_ERROR));
    env.expect_equal("DATA_ERROR ends WFI: EPC", epc, prog.addr_of("after_wfi"));
    env.block_reset();
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // Single step
  // --------------------------------------------------------------------------
  // The core stops at the access on a breakpoint and steps it. The error
  // arrives while the core is halted, and the next step takes it before its
  // bundle: a DATA_ERROR entry with IE at 1, the fault state with IE at 0.
  // A step can be over before the halted output is sampled low, so the step
  // is judged by the halt cause it leaves
  task automatic step_once();
    bit          left_halt;
    logic [31:0] value;
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd4);
    env.wait_stop(2000, left_halt);
    repeat (12) @(negedge env.ctl.clk);
    if (!env.ctl.fault) begin
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_STATUS), value);
      env.expect_equal("halt cause after a single step", value[2:0], 3'b101);
    end
  endtask

  task automatic step_case(bit ie);
    logic [38:0] flips;
    logic [31:0] word;
    logic [31:0] value;
    logic [31:0] epc;
    logic [31:0] cause;
    logic [31:0] tval;
    logic [31:0] status;
    cas_prog     prog;
    bit          left_halt;
    string       what = ie ? "step with IE at 1" : "step with IE at 0";

    flips = two_flips();
    plant(ie ? 13 : 15, flips, word);
    prog = error_program(AREA + 32'(ie ? 52 : 60), ie, "LW");
    point_tvec(prog);
    env.host.write_words(prog.base, prog.words);
    env.host.poke(env.TRAP + 32'(cas_pkg::TRAP_CAUSE), 32'h0);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_PC), prog.base);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_ADDR), prog.addr_of("access"));
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL), 32'd1);
    env.sb.armed = 0;
    env.sb.quiet = 1;
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    env.wait_stop(20000, left_halt);
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
    env.expect_equal({what, ": halted at the access"}, value, prog.addr_of("access"));
    step_once();
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
    env.expect_equal({what, ": halted after the access"}, value, prog.addr_of("trailer"));
    step_once();
    env.sb.quiet = 0;
    if (ie) begin
      trap_regs(epc, cause, tval, status);
      env.expect_equal({what, ": TRAP_CAUSE"}, cause, 32'(cas_pkg::CAUSE_DATA_ERROR));
      env.expect_equal({what, ": EPC is the stepped bundle"}, epc, prog.addr_of("trailer"));
      env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
      env.expect_equal({what, ": halted at the handler"}, value, prog.addr_of("end"));
      env.reg_read(0, 5, 0, value);
      env.expect_equal({what, ": the stepped bundle did not commit"}, value, 32'h0);
    end else begin
      env.checks++;
      if (!env.ctl.fault) env.error({what, ": the core did not stop in the fault state"});
      env.expect_equal({what, ": fault_synd"}, {env.ctl.fault_synd[31], env.ctl.fault_synd[4:0]},
                       {1'b1, 5'(cas_pkg::CAUSE_DATA_ERROR)});
      env.expect_equal({what, ": fault_addr"}, env.ctl.fault_addr, prog.addr_of("trailer"));
    end
  endtask

  task automatic ecc_step();
    ecc_setup();
    step_case(1'b1);
    step_case(1'b0);
    env.block_reset();
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // RETT and a precise fault
  // --------------------------------------------------------------------------
  // A load in a RETT bundle commits with IE at 0, so its error stops the core
  // although the RETT has set IE again. A load followed by a precise fault
  // leaves the fault to be taken first, and the error waits while IE is 0.
  task automatic ecc_rett_fault();
    logic [38:0] flips;
    logic [31:0] word;
    logic [31:0] epc;
    logic [31:0] cause;
    logic [31:0] tval;
    logic [31:0] status;
    cas_prog     prog;
    bit          reached;

    ecc_setup();

    // Precise fault in the next bundle
    flips = two_flips();
    plant(17, flips, word);
    prog = new();
    prog.li(1, AREA + 32'd68);
    prog.li(2, AREA + 32'd2);
    set_tvec(prog);
    set_status(prog, 1);
    prog.one(cas_enc::m_imm("LW", 6, 1, 0));
    prog.label("faulting");
    prog.one(cas_enc::m_imm("LW", 7, 2, 0));
    for (int index = 0; index < 4; index++) prog.one(cas_enc::i("ADDI", 5, 5, 1));
    finish(prog);
    point_tvec(prog);
    run_free(prog, reached);
    trap_regs(epc, cause, tval, status);
    env.expect_equal("precise fault after an uncorrectable load: TRAP_CAUSE", cause,
                     32'(cas_pkg::CAUSE_MISALIGNED));
    env.expect_equal("precise fault after an uncorrectable load: EPC", epc,
                     prog.addr_of("faulting"));
    env.checks++;
    if (env.ctl.fault) env.error("the error of a load made with IE at 1 stopped the core");

    // The error still pending from the run above would be taken first, so a
    // core reset drops it
    env.core_reset();

    // Load in a RETT bundle
    flips = two_flips();
    plant(19, flips, word);
    prog = new();
    prog.li(1, AREA + 32'd76);
    set_tvec(prog);
    prog.li(R_ADDR, env.TRAP + 32'(cas_pkg::TRAP_EPC));
    prog.label("epc_value");
    prog.li(R_SCRATCH, TVEC_PLACEHOLDER);
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    set_status(prog, 10);
    prog.add(cas_enc::m_imm("LW", 6, 1, 0));
    prog.add(cas_enc::rett());
    prog.stop();
    prog.label("after_rett");
    for (int index = 0; index < 8; index++) prog.one(cas_enc::i("ADDI", 5, 5, 1));
    finish(prog);
    point_tvec(prog);
    patch_li(prog, "epc_value", prog.addr_of("after_rett"));
    run_free(prog, reached);
    env.checks++;
    if (!env.ctl.fault) env.error("an uncorrectable load in a RETT bundle did not stop the core");
    env.expect_equal("load in a RETT bundle: fault_synd", {env.ctl.fault_synd[31],
                     env.ctl.fault_synd[4:0]}, {1'b1, 5'(cas_pkg::CAUSE_DATA_ERROR)});
    env.expect_equal("load in a RETT bundle: fault_addr", env.ctl.fault_addr,
                     prog.addr_of("after_rett"));
    env.block_reset();
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // DMA reads
  // --------------------------------------------------------------------------
  task automatic plant_at(logic [31:0] addr, logic [31:0] word, logic [38:0] flips,
                          int requester = REQ_HOST);
    arm(requester, flips);
    env.host.poke(addr, word);
  endtask

  // Channel c moves one 64-byte row from the DTCM to system memory
  task automatic dma_row(int channel, logic [31:0] desc_addr, logic [31:0] src,
                         logic [31:0] dst, output logic [31:0] status);
    desc_t desc;
    desc.src        = src;
    desc.dst        = dst;
    desc.row_len    = 32'd64;
    desc.row_count  = 32'd1;
    desc.src_stride = 32'd64;
    desc.dst_stride = 32'd64;
    desc.dir        = 1'b0;
    desc.irq        = 1'b0;
    desc.last       = 1'b1;
    desc.next       = 32'h0;
    write_desc(desc_addr, desc);
    setup_channel(channel, desc_addr, 1, 0);
    start_channel(channel);
    wait_channel(channel, 4000, status);
  endtask

  task automatic ecc_dma();
    localparam logic [31:0] SOURCE = AREA + 32'h100;
    localparam logic [31:0] TARGET = SYSTEM_AREA + 32'h400;
    logic [38:0] flips;
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] words[$];
    logic [63:0] seen;
    logic [63:0] marker = 64'h5A5A_A5A5_0F0F_F0F0;

    env.dma_used = 1;
    ecc_setup();
    for (int index = 0; index < 16; index++) words.push_back(env.host.next());
    env.host.write_words(SOURCE, words);
    for (int index = 0; index < 8; index++) env.sysmem.write64(TARGET + 32'(8 * index), marker, '1);

    // A corrected word is moved corrected and logged as the DMA's
    flips = one_flip();
    plant_at(SOURCE + 32'h14, words[5], flips);
    dma_row(0, DESC_AREA, SOURCE, TARGET, status);
    env.expect_equal("DMA with a corrected word: STATUS", status[11:0], 12'h002);
    seen = env.sysmem.read64(TARGET + 32'h10);
    env.expect_equal("DMA with a corrected word: data", seen, {words[5], words[4]});
    expect_log(SOURCE + 32'h14, 1'b0, 2, flips, "DMA read of a corrected word");

    // An uncorrectable word stops the channel and never leaves the block
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    for (int index = 0; index < 8; index++) env.sysmem.write64(TARGET + 32'(8 * index), marker, '1);
    flips = two_flips();
    plant_at(SOURCE + 32'h18, words[6], flips);
    dma_row(1, DESC_AREA + 32'h40, SOURCE, TARGET, status);
    env.expect_equal("DMA with an uncorrectable word: ERROR and cause", {status[11:8], status[2]},
                     {4'd9, 1'b1});
    env.host.peek(chan_reg(1, DMA_ERR_ADDR), value);
    env.expect_equal("DMA with an uncorrectable word: ERR_ADDR", value, SOURCE + 32'h18);
    seen = env.sysmem.read64(TARGET + 32'h18);
    env.expect_equal("uncorrectable word kept out of system memory", seen, marker);
    expect_log(SOURCE + 32'h18, 1'b1, 2, flips, "DMA read of an uncorrectable word");

    // An uncorrectable descriptor word stops the channel at the descriptor
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    env.host.poke(SOURCE + 32'h18, words[6]);
    begin
      desc_t desc;
      desc.src        = SOURCE;
      desc.dst        = TARGET;
      desc.row_len    = 32'd64;
      desc.row_count  = 32'd1;
      desc.src_stride = 32'd64;
      desc.dst_stride = 32'd64;
      desc.dir        = 1'b0;
      desc.irq        = 1'b0;
      desc.last       = 1'b1;
      desc.next       = 32'h0;
      write_desc(DESC_AREA + 32'h80, desc);
    end
    flips = two_flips();
    plant_at(DESC_AREA + 32'h88, 32'd64, flips);
    setup_channel(2, DESC_AREA + 32'h80, 1, 0);
    start_channel(2);
    wait_channel(2, 4000, status);
    env.expect_equal("uncorrectable descriptor word: ERROR and cause", {status[11:8], status[2]},
                     {4'd9, 1'b1});
    env.host.peek(chan_reg(2, DMA_ERR_ADDR), value);
    env.expect_equal("uncorrectable descriptor word: ERR_ADDR", value, DESC_AREA + 32'h88);
    env.host.peek(env.SYS + 32'(cas_pkg::SYS_HIRQ_STATUS), value);
    env.expect_equal("SYS_HIRQ_STATUS DMA_ERR(2) and ECC_UNCORRECTABLE", {value[13], value[10]},
                     2'b11);

    // A DMA write with the injection armed for the DMA stores the flips in
    // both halves of its first word, and both read corrected
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    sys_write(cas_pkg::SYS_ECC_COUNT, 32'h0);
    begin
      desc_t       desc;
      logic [63:0] source_word;
      desc.src        = TARGET + 32'h40;
      desc.dst        = SOURCE + 32'h80;
      desc.row_len    = 32'd8;
      desc.row_count  = 32'd1;
      desc.src_stride = 32'd8;
      desc.dst_stride = 32'd8;
      desc.dir        = 1'b1;
      desc.irq        = 1'b0;
      desc.last       = 1'b1;
      desc.next       = 32'h0;
      source_word     = {env.host.next(), env.host.next()};
      env.sysmem.write64(desc.src, source_word, '1);
      write_desc(DESC_AREA + 32'hC0, desc);
      flips = one_flip();
      arm(2, flips);
      setup_channel(3, DESC_AREA + 32'hC0, 1, 0);
      start_channel(3);
      wait_channel(3, 4000, status);
      env.expect_equal("DMA write with injected flips: STATUS", status[11:0], 12'h002);
      expect_read(SOURCE + 32'h80, source_word[31:0], RESP_OKAY, "corrected low half of a DMA write");
      expect_read(SOURCE + 32'h84, source_word[63:32], RESP_OKAY,
                  "corrected high half of a DMA write");
      sys_expect(cas_pkg::SYS_ECC_COUNT, 32'h2, "ECC_COUNT after both halves of a DMA write");
      expect_log(SOURCE + 32'h80, 1'b0, REQ_HOST, flips, "first half of a DMA write");
      sys_expect(cas_pkg::SYS_ECC_INJ_CTRL, {15'd0, 1'b0, 6'd0, 2'd2, 1'b0, flips[38:32]},
                 "ECC_INJ_CTRL after the DMA write");
    end
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // Core reset with a logged error
  // --------------------------------------------------------------------------
  // The log, the memory and the ECC source survive a core reset, and the
  // restarted firmware takes the ECC interrupt once it enables the source.
  task automatic ecc_core_reset();
    logic [38:0] flips;
    logic [31:0] word;
    logic [31:0] value;
    logic [31:0] epc;
    logic [31:0] cause;
    logic [31:0] tval;
    logic [31:0] status;
    cas_prog     prog;
    bit          reached;

    ecc_setup();
    flips = one_flip();
    plant(24, flips, word);
    expect_read(AREA + 32'd96, word, RESP_OKAY, "corrected read before the core reset");
    env.core_reset();
    sys_expect(cas_pkg::SYS_ECC_STATUS, 32'h1, "ECC_STATUS after a core reset");
    sys_expect(cas_pkg::SYS_ECC_CTRL, 32'h1, "ECC_CTRL after a core reset");
    expect_log(AREA + 32'd96, 1'b0, REQ_HOST, flips, "log after a core reset");
    env.host.peek(env.IRQ + 32'(cas_pkg::IRQ_PENDING), value);
    env.expect_equal("ECC source after a core reset", value[cas_pkg::IRQ_ECC], 1'b1);
    expect_read(AREA + 32'd96, word, RESP_OKAY, "first read after the core reset");

    prog = new();
    set_tvec(prog);
    prog.li(R_ADDR, env.IRQ + 32'(cas_pkg::IRQ_PRIO) + 32'd12);
    prog.li(R_SCRATCH, 32'h0000_0050);
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.li(R_ADDR, env.IRQ + 32'(cas_pkg::IRQ_ENABLE));
    prog.li(R_SCRATCH, 32'h1 << cas_pkg::IRQ_ECC);
    prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    set_status(prog, 1);
    prog.label("spin");
    for (int index = 0; index < 8; index++) prog.one(cas_enc::i("ADDI", 5, 5, 1));
    prog.add_ref(cas_enc::j("J", 0), "spin", FIX_J);
    prog.stop();
    finish(prog);
    point_tvec(prog);
    run_free(prog, reached);
    trap_regs(epc, cause, tval, status);
    env.expect_equal("ECC interrupt after the core reset: TRAP_CAUSE", cause,
                     32'h8000_0000 | 32'(cas_pkg::IRQ_ECC));
    env.host.peek(env.IRQ + 32'(cas_pkg::IRQ_LEVEL), value);
    env.expect_equal("ECC interrupt after the core reset: IRQ_LEVEL", value[3:0], 4'd5);
    env.block_reset();
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // Vector stores over bad halves
  // --------------------------------------------------------------------------
  // A VST at bank-word offset 2 covers half 0x144 of the area whole and half
  // 0x140 in part. The whole half is written without a read, so its error
  // neither blocks the store nor is reported, and the partial half is left
  // and reported. A masked VST with lane 0 off does the same to its first half.
  function logic [31:0] vector_word(logic [127:0] value, int byte_offset);
    return value[8*byte_offset+:32];
  endfunction

  task automatic read_vector(int index, output logic [127:0] value);
    for (int word = 0; word < 4; word++) begin
      logic [31:0] part;
      env.reg_read(1, index, word, part);
      value[32*word+:32] = part;
    end
  endtask

  task automatic ecc_vst();
    logic [38:0]  flips;
    logic [31:0]  word;
    logic [31:0]  epc;
    logic [31:0]  cause;
    logic [31:0]  tval;
    logic [31:0]  status;
    logic [127:0] vector;
    cas_prog      prog;
    bit           reached;

    ecc_setup();
    for (int index = 80; index < 92; index++) begin
      logic [31:0] fresh = env.host.next();
      env.host.poke(AREA + 32'(4 * index), fresh);
      stored[index] = fresh;
    end

    // Whole half bad: written, nothing reported
    flips = two_flips();
    plant(81, flips, word);
    prog = error_program(AREA + 32'h142, 1'b1, "VST");
    point_tvec(prog);
    run_free(prog, reached);
    trap_regs(epc, cause, tval, status);
    env.expect_equal("VST over a bad whole half takes no trap", cause, 32'h0);
    sys_expect(cas_pkg::SYS_ECC_STATUS, 32'h0, "ECC_STATUS after a VST over a bad whole half");
    read_vector(8, vector);
    expect_read(AREA + 32'h144, vector_word(vector, 2), RESP_OKAY,
                "bad whole half rewritten by the VST");

    // Partial half bad: left, reported, the rest written
    flips = two_flips();
    plant(84, flips, word);
    prog = error_program(AREA + 32'h152, 1'b1, "VST");
    point_tvec(prog);
    run_free(prog, reached);
    expect_data_error(prog, AREA + 32'h150, "VST over a bad partial half");
    read_vector(8, vector);
    expect_read(AREA + 32'h154, vector_word(vector, 2), RESP_OKAY,
                "whole half beside the refused partial half");
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
    expect_read(AREA + 32'h150, stored[84], RESP_OKAY, "partial half left by the VST");
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);

    // Masked VST, lane 0 off, over a bad first half
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    flips = two_flips();
    plant(86, flips, word);
    prog = error_program(AREA + 32'h158, 1'b1, "VST_MASKED");
    point_tvec(prog);
    run_free(prog, reached);
    trap_regs(epc, cause, tval, status);
    env.expect_equal("masked VST over a bad partial half: TRAP_CAUSE", cause,
                     32'(cas_pkg::CAUSE_DATA_ERROR));
    env.expect_equal("masked VST over a bad partial half: TRAP_TVAL", tval, AREA + 32'h158);
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
    expect_read(AREA + 32'h158, stored[86], RESP_OKAY, "half left by the masked VST");
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);
    env.block_reset();
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // A write right after a corrected read (review finding E1)
  // --------------------------------------------------------------------------
  // A load meets a half with one flipped bit, and a store to that half
  // follows in the next bundle or one later, whole or as a byte, from LS0 or
  // from LS1. A write-back of the old word after the store would bring the
  // old data back, so the half is loaded again and read with CHECK at 0.
  localparam int WAR_FIRST = 48;
  localparam logic [31:0] WAR_OTHER = AREA + 32'h0E0;

  task automatic ecc_write_after_read();
    logic [31:0] word;
    logic [31:0] value;
    logic [31:0] expected[8];
    cas_prog     prog;
    bit          reached;

    ecc_setup();
    prog = new();
    prog.li(2, WAR_OTHER);
    for (int case_index = 0; case_index < 8; case_index++) begin
      bit          gap = case_index[0];
      bit          partial = case_index[1];
      bit          second_slot = case_index[2];
      logic [31:0] fresh = env.host.next();
      plant(WAR_FIRST + case_index, one_flip(), word);
      expected[case_index] = partial ? {word[31:8], fresh[7:0]} : fresh;
      stored[WAR_FIRST+case_index] = expected[case_index];
      prog.li(1, AREA + 32'(4 * (WAR_FIRST + case_index)));
      prog.li(7, fresh);
      if (second_slot) prog.add(cas_enc::m_imm("LW", 20, 2, 0));
      prog.add(cas_enc::m_imm("LW", 6, 1, 0));
      prog.stop();
      if (gap) prog.one(cas_enc::nop());
      if (second_slot) prog.add(cas_enc::m_imm("LW", 21, 2, 0));
      prog.add(cas_enc::m_imm(partial ? "SB" : "SW", 7, 1, 0));
      prog.stop();
      prog.one(cas_enc::m_imm("LW", 10 + case_index, 1, 0));
    end
    finish(prog);
    run_free(prog, reached);
    for (int case_index = 0; case_index < 8; case_index++) begin
      string what = $sformatf("%s %s %s after a corrected read", case_index[2] ? "LS1" : "LS0",
                              case_index[1] ? "SB" : "SW",
                              case_index[0] ? "two cycles" : "one cycle");
      env.reg_read(0, 10 + case_index, 0, value);
      env.expect_equal({what, ": load after the store"}, value, expected[case_index]);
    end
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
    for (int case_index = 0; case_index < 8; case_index++) begin
      expect_read(AREA + 32'(4 * (WAR_FIRST + case_index)), expected[case_index], RESP_OKAY,
                  $sformatf("write after a corrected read, case %0d: stored word", case_index));
    end
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);
    env.block_reset();
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // Gather and scatter over a bad half
  // --------------------------------------------------------------------------
  // Engine 0 steps through eight consecutive elements at QPP_BASE, so lane l
  // uses the low half of bank word l. Lane 0 meets a bad half: a VLDQ takes
  // DATA_ERROR with its address, and a VSTQ leaves that half and writes the
  // other lanes.
  localparam logic [31:0] QPP_BASE = AREA + 32'h40;

  function cas_prog qpp_error_program(bit store);
    cas_prog prog = new();
    prog.li(5, 32'h0);
    set_tvec(prog);
    set_status(prog, 1);
    setup(prog, 0, stride(QPP_BASE, 0, QPP_K));
    prog.label("access");
    prog.one(store ? cas_enc::vstq(12, 0) : cas_enc::vldq(12, 0));
    prog.label("trailer");
    for (int index = 0; index < TRAILER; index++) prog.one(cas_enc::i("ADDI", 5, 5, 1));
    finish(prog);
    point_tvec(prog);
    return prog;
  endfunction

  task automatic ecc_qpp();
    logic [38:0]  flips;
    logic [31:0]  word;
    logic [127:0] vector;
    cas_prog      prog;
    bit           reached;

    for (int store = 0; store < 2; store++) begin
      string what = store ? "VSTQ over a bad half" : "VLDQ over a bad half";
      prog = qpp_error_program(store);
      load_tables();
      ecc_setup();
      flips = two_flips();
      plant(16, flips, word);
      run_free(prog, reached);
      expect_data_error(prog, QPP_BASE, what);
      expect_log(QPP_BASE, 1'b1, REQ_LS0, flips, what);
      if (store) begin
        read_vector(12, vector);
        sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
        expect_read(QPP_BASE, stored[16], RESP_OKAY, "VSTQ: bad half left");
        expect_read(QPP_BASE + 32'd8, {stored[18][31:16], vector[31:16]}, RESP_OKAY,
                    "VSTQ: lane 1 written");
        sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);
      end
      sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    end
    env.block_reset();
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // A pending DATA_ERROR against an interrupt and a core reset
  // --------------------------------------------------------------------------
  // The load commits with IE at 1 and its bundle clears IE, so the error
  // waits. The doorbell interrupt is pending and enabled as well when IE is
  // set again, and DATA_ERROR goes first. A second run leaves the error
  // pending at a halt, and a core reset drops it.
  function cas_prog pending_program(logic [31:0] word_addr, bit take);
    cas_prog prog = new();
    prog.li(1, word_addr);
    set_tvec(prog);
    set_status(prog, 1);
    prog.one(cas_enc::u("MOVI", 11, 0));
    prog.add(cas_enc::m_imm("LW", 6, 1, 0));
    prog.add(cas_enc::m_imm("SW", 11, R_ADDR, 0));
    prog.stop();

    // The doorbell is enabled while IE is 0, so it waits with the error
    prog.li(12, env.IRQ + 32'(cas_pkg::IRQ_PRIO) + 32'd12);
    prog.li(13, 32'h0000_0007);
    prog.one(cas_enc::m_imm("SW", 13, 12, 0));
    prog.li(12, env.IRQ + 32'(cas_pkg::IRQ_ENABLE));
    prog.li(13, 32'h1 << cas_pkg::IRQ_DOORBELL);
    prog.one(cas_enc::m_imm("SW", 13, 12, 0));
    for (int index = 0; index < 12; index++) prog.one(cas_enc::i("ADDI", 5, 5, 1));
    prog.label("set_ie");
    if (take) prog.one(cas_enc::m_imm("SW", R_SCRATCH, R_ADDR, 0));
    prog.label("after_ie");
    for (int index = 0; index < 4; index++) prog.one(cas_enc::i("ADDI", 5, 5, 1));
    prog.label("stop");
    prog.add_ref(cas_enc::j("J", 0), "stop", FIX_J);
    prog.stop();
    finish(prog);
    point_tvec(prog);
    return prog;
  endfunction

  task automatic ecc_pending();
    logic [38:0] flips;
    logic [31:0] word;
    logic [31:0] value;
    logic [31:0] epc;
    logic [31:0] cause;
    logic [31:0] tval;
    logic [31:0] status;
    cas_prog     prog;
    bit          reached;
    bit          left_halt;

    ecc_setup();
    flips = two_flips();
    plant(28, flips, word);
    env.host.poke(env.SYS + 32'(cas_pkg::SYS_DOORBELL_C), 32'h1);
    prog = pending_program(AREA + 32'd112, 1'b1);
    run_free(prog, reached);
    trap_regs(epc, cause, tval, status);
    env.expect_equal("DATA_ERROR ahead of a pending interrupt: TRAP_CAUSE", cause,
                     32'(cas_pkg::CAUSE_DATA_ERROR));
    env.expect_equal("DATA_ERROR ahead of a pending interrupt: TRAP_TVAL", tval, AREA + 32'd112);
    env.expect_equal("DATA_ERROR ahead of a pending interrupt: EPC", epc, prog.addr_of("after_ie"));
    env.host.peek(env.IRQ + 32'(cas_pkg::IRQ_PENDING), value);
    env.expect_equal("doorbell still pending after DATA_ERROR", value[cas_pkg::IRQ_DOORBELL], 1'b1);

    // Halted with the error pending, then a core reset
    env.core_reset();
    prog = pending_program(AREA + 32'd112, 1'b0);
    env.host.write_words(prog.base, prog.words);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_PC), prog.base);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_ADDR), prog.addr_of("set_ie"));
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_CTRL), 32'd1);
    env.sb.armed = 0;
    env.sb.quiet = 1;
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    env.wait_stop(20000, left_halt);
    env.core_reset();
    env.host.poke(env.TRAP + 32'(cas_pkg::TRAP_STATUS), 32'h1);
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_PC), prog.addr_of("after_ie"));
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_BP_ADDR), prog.addr_of("stop"));
    env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    env.wait_stop(20000, left_halt);
    repeat (8) @(negedge env.ctl.clk);
    env.sb.quiet = 0;
    env.host.peek(env.DBG + 32'(cas_pkg::DBG_PC), value);
    env.expect_equal("no DATA_ERROR after a core reset", value, prog.addr_of("stop"));
    trap_regs(epc, cause, tval, status);
    env.expect_equal("no DATA_ERROR after a core reset: TRAP_CAUSE", cause, 32'h0);
    env.block_reset();
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // Random traffic with the check on
  // --------------------------------------------------------------------------
  // Every half is written whole before the run, and each half gets at most one
  // flip, so no read can find two. Corrected reads change no architectural
  // result, so the scoreboard and the final compare judge the run as with the
  // check off, and no half may read uncorrectable.
  function int unsigned flip_next();
    flip_state ^= flip_state << 13;
    flip_state ^= flip_state >> 17;
    flip_state ^= flip_state << 5;
    return flip_state;
  endfunction

  task automatic flipper(int gap_min, int gap_max);
    int halves = int'(env.model.dtcm_size >> 2);
    flip_state = 32'(seed) ^ 32'hEC0_0DD5;
    if (flip_state == 0) flip_state = 1;
    flips_made = 0;
    flip_done  = 0;
    while (!flip_stop) begin
      int half_index;
      repeat (gap_min + int'(flip_next() % 32'(gap_max - gap_min + 1))) @(negedge env.ctl.clk);
      half_index = int'(flip_next() % 32'(halves));
      if (flipped.exists(half_index) || flip_stop) continue;
      flipped[half_index] = 1;
      @(posedge env.ctl.clk);
      #1;
      env.ctl.flip_bank = 3'(half_index >> 1);
      env.ctl.flip_half = 1'(half_index);
      env.ctl.flip_row  = 11'(half_index >> 4);
      env.ctl.flip_bit  = 6'(flip_next() % 32'd39);
      env.ctl.flip_req  = 1'b1;
      @(negedge env.ctl.clk);
      #1;
      env.ctl.flip_req = 1'b0;
      flips_made++;
    end
    flip_done = 1;
  endtask

  task automatic with_flips_begin();
    flip_stop = 0;
    flipped.delete();
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    sys_write(cas_pkg::SYS_ECC_COUNT, 32'h0);
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);
    fork
      flipper(100, 1500);
    join_none
  endtask

  task automatic with_flips_end(string what);
    logic [31:0] status;
    logic [31:0] count;
    flip_stop = 1;
    wait (flip_done);
    env.host.peek(env.SYS + 32'(cas_pkg::SYS_ECC_STATUS), status);
    env.host.peek(env.SYS + 32'(cas_pkg::SYS_ECC_COUNT), count);
    env.expect_equal({what, ": no uncorrectable half"}, status[1], 1'b0);
    env.checks++;
    if (flips_made == 0) env.error({what, ": no flip was made"});
    $display("%s: %0d single-bit flips, %0d corrected half reads", what, flips_made, count);
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
  endtask

  task automatic ecc_random();
    with_flips_begin();
    random_program(400);
    with_flips_end("ecc_random");
  endtask

  // The load test writes only its own areas, so the rest of the DTCM is
  // written whole first
  task automatic ecc_dma_load();
    cas_fill fill = new(env, seed);
    with_flips_begin();
    fill.dtcm(32'h0);
    dma_load();
    with_flips_end("ecc_dma_load");
  endtask

  // --------------------------------------------------------------------------
  // CHECK changed by the host while the core runs
  // --------------------------------------------------------------------------
  // A loop loads one bad half in each of its trips and counts the trips in
  // r5, and the handler logs r5 at each DATA_ERROR. The host turns CHECK off
  // and on again in mid-run. Every trip made with the check on must raise
  // exactly one DATA_ERROR, so the logged counts step by one except for one
  // gap, the trips made with the check off, and the load always returns the
  // stored bits.
  localparam int TOGGLE_TRIPS = 400;

  task automatic finish_free(output bit reached);
    bit left_halt;
    env.wait_stop(200000, left_halt);
    repeat (8) @(negedge env.ctl.clk);
    env.sb.quiet = 0;
    reached = env.ctl.halted && !env.ctl.fault;
    if (!reached) env.error("cycle watchdog: the ECC program did not reach its end");
  endtask

  task automatic ecc_check_toggle();
    logic [38:0] flips;
    logic [31:0] word;
    logic [31:0] value;
    logic [31:0] pointer;
    logic [31:0] counts[$];
    cas_prog     prog;
    bit          reached;
    int          gaps = 0;
    int          gap = 0;

    ecc_setup();
    flips = two_flips();
    plant(20, flips, word);
    prog = new();
    prog.add_ref(cas_enc::j("J", 0), "start", FIX_J);
    prog.stop();
    prog.label("handler");
    prog.one(cas_enc::m_imm("SW", 5, 21, 1));
    prog.one(cas_enc::rett());
    prog.label("start");
    prog.li(21, LOG_AREA);
    prog.li(1, AREA + 32'd80);
    prog.li(5, 32'h0);
    prog.li(28, 32'(TOGGLE_TRIPS));
    set_tvec(prog);
    set_status(prog, 1);
    prog.add_ref(cas_enc::loopr(0, 0, 28, 0), "loop_end", FIX_END);
    prog.stop();
    prog.one(cas_enc::m_imm("LW", 6, 1, 0));
    prog.one(cas_enc::i("ADDI", 5, 5, 1));
    prog.one(cas_enc::i("ADDI", 8, 8, 1));
    prog.one(cas_enc::i("ADDI", 9, 9, 1));
    prog.label("loop_end");
    finish(prog);
    patch_li(prog, "tvec_value", prog.addr_of("handler"));

    start_free(prog);
    repeat (1500) @(negedge env.ctl.clk);
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
    repeat (300) @(negedge env.ctl.clk);
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);
    finish_free(reached);

    env.reg_read(0, 5, 0, value);
    env.expect_equal("CHECK changes in mid-run: trips", value, 32'(TOGGLE_TRIPS));
    env.reg_read(0, 6, 0, value);
    env.expect_equal("CHECK changes in mid-run: stored bits loaded", value, stored[20]);
    env.reg_read(0, 21, 0, pointer);
    for (logic [31:0] addr = LOG_AREA; addr < pointer; addr += 4) begin
      env.host.peek(addr, value);
      counts.push_back(value);
    end
    env.checks++;
    if (counts.size() < 2) begin
      env.error("CHECK changes in mid-run: fewer than two DATA_ERROR entries");
    end else begin
      for (int index = 1; index < counts.size(); index++) begin
        int step = int'(counts[index] - counts[index-1]);
        if (step == 1) continue;
        if (step > 1) begin
          gaps++;
          gap = step - 1;
        end else begin
          env.error($sformatf("CHECK changes in mid-run: entry %0d logged trip %0d after %0d",
                              index, counts[index], counts[index-1]));
        end
      end
      if (gaps != 1) env.error($sformatf("CHECK changes in mid-run: %0d gaps in the entries, 1 expected", gaps));
      if (counts[0] > 3 || TOGGLE_TRIPS - counts[$] > 3)
        env.error($sformatf("CHECK changes in mid-run: entries from trip %0d to %0d of %0d", counts[0],
                            counts[$], TOGGLE_TRIPS));
    end
    $display("ecc_check_toggle: %0d DATA_ERROR entries, %0d trips without one while CHECK was 0",
             counts.size(), gap);
    env.block_reset();
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // A write-back held by traffic, and the two resets
  // --------------------------------------------------------------------------
  // A loop reads bank 2 in every cycle, one of its loads from a half with a
  // flipped bit, so the write-back of that half must wait. Each load has a
  // destination of its own, because a bundle that writes the destination of
  // a load in flight waits in DE and leaves the bank idle. A core reset leaves the
  // entry, which is made once the bank is idle, and a block reset drops it,
  // so that the macro keeps the flipped word.
  task automatic ecc_reset_write_back();
    logic [38:0] flips;
    logic [38:0] macro_word;
    logic [31:0] word;
    logic [31:0] value;
    cas_prog     prog;

    for (int reset_kind = 0; reset_kind < 2; reset_kind++) begin
      string what = reset_kind == 0 ? "core reset" : "block reset";
      ecc_setup();
      flips = one_flip();
      plant(4, flips, word);
      prog = new();
      prog.li(1, AREA + 32'h10);
      prog.li(2, AREA + 32'h50);
      prog.li(3, AREA + 32'h90);
      prog.li(28, 32'd100000);
      prog.add_ref(cas_enc::loopr(0, 0, 28, 0), "loop_end", FIX_END);
      prog.stop();
      prog.one(cas_enc::m_imm("LW", 6, 1, 0));
      for (int index = 0; index < 3; index++) begin
        prog.one(cas_enc::m_imm("LW", 10 + 2 * index, 2, 0));
        prog.one(cas_enc::m_imm("LW", 11 + 2 * index, 3, 0));
      end
      prog.label("loop_end");
      finish(prog);
      start_free(prog);
      repeat (200) @(negedge env.ctl.clk);
      peek_macro(AREA + 32'h10, macro_word);
      env.expect_equal({what, ": write-back held by traffic"}, macro_word,
                       cas_ecc_ref_pkg::ecc_encode(word) ^ flips);
      if (reset_kind == 0) begin
        env.core_reset();
        repeat (4) @(negedge env.ctl.clk);
        peek_macro(AREA + 32'h10, macro_word);
        env.expect_equal("core reset: write-back made once the bank is idle", macro_word,
                         cas_ecc_ref_pkg::ecc_encode(word));
        env.reg_read(0, 6, 0, value);
        env.expect_equal("core reset: register file cleared", value, 32'h0);
        sys_expect(cas_pkg::SYS_ECC_STATUS, 32'h1, "core reset: ECC_STATUS kept");
      end else begin
        env.block_reset();
        repeat (4) @(negedge env.ctl.clk);
        peek_macro(AREA + 32'h10, macro_word);
        env.expect_equal("block reset: write-back dropped", macro_word,
                         cas_ecc_ref_pkg::ecc_encode(word) ^ flips);
        expect_read(AREA + 32'h10, word ^ flips[31:0], RESP_OKAY,
                    "block reset: stored bits with CHECK at 0");
      end
      env.block_reset();
    end
    smoke();
  endtask

  // --------------------------------------------------------------------------
  // Random program judged by the model, with flips of weight 1 and 2
  // --------------------------------------------------------------------------
  // Before the start, MODEL_FLIPS halves get a flip of weight 1 or 2, most
  // of them among the halves that a run of a second model without flips
  // touches, so that the program meets them. Then the bench halts the core
  // now and then, waits for the write-backs, flips data or check bits of new
  // halves in the SRAM models and in the model alike, and resumes. Most of
  // them are taken from the halves the program used last. A half is flipped
  // once in a run. The handler of the program reads TRAP_TVAL after each
  // DATA_ERROR, and the scoreboard judges that value, the entry point and the
  // bound. Now and then the halt turns CHECK off or on again, and the model
  // follows. Before it goes off, every half the model repaired is read from
  // the SRAM model, and one whose write-back was dropped, which the
  // specification allows while the entry is full, keeps its old word in the
  // model too. At the end every stored code word must be the model's, the
  // status must show what the model saw, and with the check off the stored
  // data is compared as in any random run.
  localparam int MODEL_FLIP_ROUNDS = 24;
  localparam int MODEL_FLIPS = 120;

  task automatic flip_macro(logic [31:0] half, int bit_index);
    @(posedge env.ctl.clk);
    #1;
    env.ctl.flip_bank = half[5:3];
    env.ctl.flip_half = half[2];
    env.ctl.flip_row  = 11'(half >> 6);
    env.ctl.flip_bit  = 6'(bit_index);
    env.ctl.flip_req  = 1'b1;
    @(negedge env.ctl.clk);
    #1;
    env.ctl.flip_req = 1'b0;
    env.model.ecc_flip(half, bit_index);
  endtask

  task automatic peek_macro(logic [31:0] half, output logic [38:0] word);
    env.ctl.peek_bank = half[5:3];
    env.ctl.peek_half = half[2];
    env.ctl.peek_row  = 11'(half >> 6);
    #1;
    word = env.ctl.peek_word;
  endtask

  function logic [31:0] flip_target();
    for (int tries = 0; tries < 20; tries++) begin
      logic [31:0] half;
      if (env.model.ecc_recent.size() > 0 && gen.chance(75))
        half = env.model.ecc_recent[gen.range(0, env.model.ecc_recent.size() - 1)];
      else half = 32'(4 * gen.range(0, cas_gen::DATA_WORDS - 1));
      if (flippable(half)) return half;
    end
    return 32'hFFFF_FFFF;
  endfunction

  // Halves the model repaired: the word of the write-back, or the old one
  task automatic follow_write_backs(ref int dropped);
    foreach (env.model.ecc_repaired[index]) begin
      logic [31:0] half = 32'(4 * index);
      logic [38:0] word;
      peek_macro(half, word);
      if (word !== env.model.ecc_word(half) && word === env.model.ecc_repaired[index]) begin
        env.model.ecc_adopt(half, word);
        dropped++;
      end
    end
    env.model.ecc_repaired.delete();
  endtask

  // The start values of the QPP engines come from a table that must read
  // as written, also while CHECK is 0, or the engines leave the ranges the
  // generator planned for, so its halves are never flipped. Neither are the
  // handler's save words and the DMA descriptor.
  function bit flippable(logic [31:0] half);
    bit table_half = half >= cas_gen::QPP_TABLE &&
        half < cas_gen::QPP_TABLE + 32'(32 * cas_gen::QPP_TABLE_SLOTS);
    bit save_half = half >= cas_gen::ECC_SAVE && half < cas_gen::ECC_SAVE + 32'd8;
    bit desc_half = half >= DESC_AREA && half < DESC_AREA + 32'd32;
    return half < env.model.dtcm_size && env.model.word_known(half) &&
        !flipped.exists(int'(half >> 2)) && !table_half && !save_half && !desc_half;
  endfunction

  task automatic flip_half(logic [31:0] half, ref int singles, ref int doubles);
    int first = gen.range(0, 38);
    flipped[int'(half>>2)] = 1;
    flipped_halves.push_back(half);
    flip_macro(half, first);
    if (gen.chance(50)) begin
      flip_macro(half, (first + gen.range(1, 38)) % 39);
      doubles++;
    end else begin
      singles++;
    end
  endtask

  // The halves that the program touches when nothing fails
  function void touched_halves(cas_prog prog, ref logic [31:0] halves[$]);
    cas_isa_model dry = new(env.build_m);
    bit           seen[int];
    logic [31:0]  end_pc = prog.addr_of("end");
    int           steps;
    dry.dtcm       = env.model.dtcm;
    dry.dtcm_known = env.model.dtcm_known;
    dry.ecc_code   = env.model.ecc_code;
    dry.itcm       = env.model.itcm;
    dry.start_pc   = prog.base;
    dry.pc         = prog.base;
    for (steps = 0; steps < 50000 && dry.pc != end_pc && !dry.stopped; steps++) begin
      void'(dry.step());
      foreach (dry.ecc_recent[index]) begin
        logic [31:0] half = dry.ecc_recent[index];
        if (!seen.exists(int'(half >> 2))) begin
          seen[int'(half>>2)] = 1;
          halves.push_back(half);
        end
      end
      dry.ecc_recent.delete();
    end
    $display("ecc_model: without flips the program ends after %0d bundles at %08h", steps, dry.pc);
  endfunction

  // Host accesses at a halt, judged by the model: reads of flipped and of
  // used halves, a byte write, and a whole write with the injection armed
  // for the host. Writes go only to halves that may be flipped.
  function logic [31:0] probe_target();
    if (flipped_halves.size() > 0 && gen.chance(50))
      return flipped_halves[gen.range(0, flipped_halves.size() - 1)];
    if (env.model.ecc_recent.size() > 0 && gen.chance(50))
      return env.model.ecc_recent[gen.range(0, env.model.ecc_recent.size() - 1)];
    return 32'(4 * gen.range(0, cas_gen::DATA_WORDS - 1));
  endfunction

  function logic [1:0] model_response(logic [31:0] half, output logic [31:0] data);
    logic [6:0] syndrome;
    data = env.model.get_dtcm_word(half);
    if (!env.model.ecc_check) return RESP_OKAY;
    return (cas_ecc_ref_pkg::ecc_decode(env.model.ecc_word(half), data, syndrome) ==
            cas_ecc_ref_pkg::HALF_UNCORRECTABLE) ? RESP_SLVERR : RESP_OKAY;
  endfunction

  task automatic host_probe(ref int reads, ref int refusals, ref int injected);
    logic [31:0] half;
    logic [31:0] value;
    logic [31:0] expected;
    logic [ 1:0] resp;
    logic [ 1:0] expected_resp;
    for (int probe = 0; probe < 4; probe++) begin
      half = probe_target();
      if (!env.model.word_known(half)) continue;
      expected_resp = model_response(half, expected);
      void'(env.model.ecc_read_half(half, 0));
      env.model.ecc_bad[0].delete();
      env.host.read32(half, value, resp);
      env.expect_equal($sformatf("ecc_model: host read of %08h", half), {resp, value},
                       {expected_resp, expected});
      reads++;
      if (expected_resp == RESP_SLVERR) refusals++;
    end

    half = probe_target();
    if (flippable(half) || flipped.exists(int'(half >> 2))) begin
      int          lane = gen.range(0, 3);
      logic [ 7:0] byte_value = 8'(gen.range(0, 255));
      logic [31:0] data[$];
      logic [ 3:0] strobes[$];
      bit          refused;
      env.model.gather8(half + 32'(lane), byte_value, 0);
      env.model.flush_writes();
      refused = env.model.ecc_bad[0].size() > 0;
      env.model.ecc_bad[0].delete();
      data.push_back(32'(byte_value) << (8 * lane));
      strobes.push_back(4'b0001 << lane);
      env.host.write_burst(half, data, strobes, resp);
      env.expect_equal($sformatf("ecc_model: host byte write to %08h", half + 32'(lane)), resp,
                       refused ? RESP_SLVERR : RESP_OKAY);
      if (refused) refusals++;
    end

    half = flip_target();
    if (half != 32'hFFFF_FFFF) begin
      logic [38:0] flips = '0;
      logic [31:0] word = env.host.next();
      for (int weight = gen.range(0, 2); weight > 0; weight--) flips[gen.range(0, 38)] = 1'b1;
      arm(REQ_HOST, flips);
      env.host.poke(half, word);
      env.model.set_dtcm_word(half, word);
      env.model.ecc_adopt(half, env.model.ecc_word(half) ^ flips);
      flipped[int'(half>>2)] = 1;
      flipped_halves.push_back(half);
      injected++;
    end
  endtask

  // A DMA row of 64 bytes from the DTCM to system memory at a halt, most
  // often over a flipped half. The model gives the first word with an
  // uncorrectable half, at which the channel must stop with cause
  // DATA_ERROR, and the corrected data of the words before it. The words
  // from the failing one on must not reach system memory, and each word
  // before it arrives with its data or, in the burst of the failing word,
  // not at all. The halves after the failing word may have been read ahead,
  // so the model reads them too, without counting them as seen.
  localparam logic [31:0] MODEL_DMA_TARGET = SYSTEM_AREA + 32'h800;
  localparam logic [63:0] MODEL_DMA_MARKER = 64'hA5A5_5A5A_C3C3_3C3C;

  task automatic dma_probe(ref int rows, ref int stops);
    logic [31:0] source = {probe_target()[31:3], 3'b000} - 32'(8 * gen.range(0, 3));
    logic [63:0] expected[8];
    logic [31:0] status;
    logic [31:0] value;
    int          failing = -1;
    bit          corrected_seen = env.model.ecc_corrected_seen;
    bit          uncorrectable_seen = env.model.ecc_uncorrectable_seen;
    desc_t       desc;
    if (source + 32'd64 > env.model.dtcm_size) return;
    for (int word = 0; word < 8; word++) begin
      logic [31:0] half = source + 32'(8 * word);
      if (!env.model.word_known(half) || !env.model.word_known(half + 32'd4)) return;
    end
    for (int word = 0; word < 8; word++) begin
      logic [31:0] half = source + 32'(8 * word);
      logic [31:0] low;
      logic [31:0] high;
      bit          bad;
      bad = model_response(half, low) == RESP_SLVERR;
      bad = (model_response(half + 32'd4, high) == RESP_SLVERR) || bad;
      expected[word] = {high, low};
      void'(env.model.ecc_read_half(half, 0));
      void'(env.model.ecc_read_half(half + 32'd4, 0));
      if (failing < 0) begin
        corrected_seen     = env.model.ecc_corrected_seen;
        uncorrectable_seen = env.model.ecc_uncorrectable_seen;
      end
      if (bad && failing < 0) failing = word;
    end
    env.model.ecc_bad[0].delete();
    env.model.ecc_corrected_seen     = corrected_seen;
    env.model.ecc_uncorrectable_seen = uncorrectable_seen;

    for (int word = 0; word < 8; word++) begin
      env.sysmem.write64(MODEL_DMA_TARGET + 32'(8 * word), MODEL_DMA_MARKER, '1);
    end
    desc.src        = source;
    desc.dst        = MODEL_DMA_TARGET;
    desc.row_len    = 32'd64;
    desc.row_count  = 32'd1;
    desc.src_stride = 32'd64;
    desc.dst_stride = 32'd64;
    desc.dir        = 1'b0;
    desc.irq        = 1'b0;
    desc.last       = 1'b1;
    desc.next       = 32'h0;
    write_desc(DESC_AREA, desc);
    for (int word = 0; word < 8; word++) begin
      env.host.peek(DESC_AREA + 32'(4 * word), value);
      env.model.set_dtcm_word(DESC_AREA + 32'(4 * word), value);
    end
    setup_channel(0, DESC_AREA, 1, 0);
    start_channel(0);
    wait_channel(0, 4000, status);
    rows++;
    if (failing >= 0) begin
      stops++;
      env.expect_equal($sformatf("ecc_model: DMA row at %08h, STATUS cause and ERROR", source),
                       {status[11:8], status[2]}, {4'd9, 1'b1});
      env.host.peek(chan_reg(0, DMA_ERR_ADDR), value);
      env.expect_equal($sformatf("ecc_model: DMA row at %08h, ERR_ADDR", source), value,
                       source + 32'(8 * failing));
    end else begin
      env.expect_equal($sformatf("ecc_model: DMA row at %08h, STATUS", source), status[11:0],
                       12'h002);
    end
    for (int word = 0; word < 8; word++) begin
      logic [63:0] seen = env.sysmem.read64(MODEL_DMA_TARGET + 32'(8 * word));
      bit          allowed = (failing < 0 || word < failing) ? seen === expected[word] : 1'b0;
      if (failing >= 0 && seen === MODEL_DMA_MARKER) allowed = 1'b1;
      env.checks++;
      if (!allowed) env.error($sformatf("ecc_model: DMA word %0d of the row at %08h arrived as %016h, model %016h",
                                        word, source, seen, expected[word]));
    end
  endtask

  task automatic ecc_model();
    cas_prog     prog;
    cas_fill     fill = new(env, seed);
    bit          reached;
    bit          left_halt = 0;
    int          singles = 0;
    int          doubles = 0;
    int          rounds = 0;
    int          mismatches = 0;
    int          dropped = 0;
    int          toggles = 0;
    int          host_reads = 0;
    int          host_refusals = 0;
    int          injected = 0;
    int          dma_rows = 0;
    int          dma_stops = 0;
    bit          check = 1;
    logic [31:0] touched[$];
    logic [31:0] value;

    env.dma_used    = 1;
    gen.ecc_handler = 1;
    prog = gen.program_random(600);
    env.load_random_data(gen);
    fill.dtcm(32'(4 * cas_gen::DATA_WORDS));
    env.load_program(prog);
    fill.itcm(prog);
    fill.report("ecc_model");
    flipped.delete();
    flipped_halves.delete();
    sys_write(cas_pkg::SYS_ECC_STATUS, 32'h3);
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h1);
    env.model.ecc_check = 1;
    env.model.ecc_corrected_seen     = 0;
    env.model.ecc_uncorrectable_seen = 0;
    env.model.ecc_repaired.delete();
    touched_halves(prog, touched);
    for (int flip = 0; flip < MODEL_FLIPS; flip++) begin
      logic [31:0] half = 32'(4 * gen.range(0, cas_gen::DATA_WORDS - 1));
      if (touched.size() > 0 && gen.chance(80)) half = touched[gen.range(0, touched.size() - 1)];
      if (flippable(half)) flip_half(half, singles, doubles);
    end
    env.begin_run(prog);

    while (rounds < MODEL_FLIP_ROUNDS) begin
      int gap = gen.range(60, 400);
      longint start_cycle = env.ctl.cycle;
      while (env.ctl.cycle - start_cycle < gap) begin
        @(negedge env.ctl.clk);
        if (!env.ctl.halted) left_halt = 1;
        if ((left_halt && env.ctl.halted) || env.ctl.fault) break;
      end
      if ((left_halt && env.ctl.halted) || env.ctl.fault) break;
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd1);
      start_cycle = env.ctl.cycle;
      while (!env.ctl.halted && !env.ctl.fault && env.ctl.cycle - start_cycle < 2000)
      @(negedge env.ctl.clk);
      repeat (8) @(negedge env.ctl.clk);
      if (env.ctl.fault || env.sb.done || !env.ctl.halted) break;
      rounds++;
      for (int flip = 0, count = gen.range(1, 3); flip < count; flip++) begin
        logic [31:0] half = flip_target();
        if (half != 32'hFFFF_FFFF) flip_half(half, singles, doubles);
      end
      host_probe(host_reads, host_refusals, injected);
      if (gen.chance(50)) dma_probe(dma_rows, dma_stops);
      if (gen.chance(20)) begin
        if (check) follow_write_backs(dropped);
        check = !check;
        sys_write(cas_pkg::SYS_ECC_CTRL, 32'(check));
        env.model.ecc_check = check;
        toggles++;
      end
      env.host.poke(env.DBG + 32'(cas_pkg::DBG_CTRL), 32'd2);
    end
    if (!(left_halt && env.ctl.halted) && !env.ctl.fault) begin
      bit resumed_halt;
      env.wait_stop(50 * 600 + 100000, resumed_halt);
    end
    env.end_run(prog, 50 * 600 + 100000, 1'b1, reached);

    // Stored code words
    follow_write_backs(dropped);
    for (logic [31:0] half = 0; half < env.model.dtcm_size; half += 4) begin
      logic [38:0] word;
      if (!env.model.word_known(half)) continue;
      peek_macro(half, word);
      env.checks++;
      if (word !== env.model.ecc_word(half)) begin
        mismatches++;
        if (mismatches <= 8)
          env.error($sformatf("ecc_model: macro word of half %08h is %010h, model %010h", half, word,
                              env.model.ecc_word(half)));
      end
    end
    env.host.peek(env.SYS + 32'(cas_pkg::SYS_ECC_STATUS), value);
    env.expect_equal("ecc_model: ECC_STATUS", value[1:0], {env.model.ecc_uncorrectable_seen,
                                                           env.model.ecc_corrected_seen});
    env.checks++;
    if (!env.model.ecc_uncorrectable_seen || env.sb.data_errors == 0)
      env.error("ecc_model: no access met an uncorrectable half");
    if (!env.model.ecc_corrected_seen) env.error("ecc_model: no access met a corrected half");

    // Stored data with the check off
    sys_write(cas_pkg::SYS_ECC_CTRL, 32'h0);
    env.model.ecc_check = 0;
    if (reached) env.compare_state(32'h0, env.model.dtcm_size);
    $display("ecc_model: %0d halts, %0d CHECK changes, %0d single and %0d double flips, %0d bundles",
             rounds, toggles, singles, doubles, env.sb.commits);
    $display("ecc_model: %0d DATA_ERROR entries, %0d of them with a choice of TVAL",
             env.sb.data_errors, env.sb.error_choices);
    $display("ecc_model: %0d dropped write-backs", dropped);
    $display("ecc_model: %0d host reads, %0d host accesses refused, %0d injected host writes",
             host_reads, host_refusals, injected);
    $display("ecc_model: %0d DMA rows, %0d of them stopped by DATA_ERROR", dma_rows, dma_stops);
    $display("ecc_model: failing accesses: scalar load %0d, VLD %0d, VLDQ %0d",
             env.sb.error_kinds[0], env.sb.error_kinds[1], env.sb.error_kinds[2]);
    $display("ecc_model: failing accesses: partial store %0d, VSTQ %0d, merged %0d",
             env.sb.error_kinds[3], env.sb.error_kinds[4], env.sb.error_kinds[5]);
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "ecc_host": ecc_host();
      "ecc_registers": ecc_registers();
      "ecc_core": ecc_core();
      "ecc_trap_wfi": ecc_trap_wfi();
      "ecc_dma": ecc_dma();
      "ecc_step": ecc_step();
      "ecc_rett_fault": ecc_rett_fault();
      "ecc_random": ecc_random();
      "ecc_core_reset": ecc_core_reset();
      "ecc_vst": ecc_vst();
      "ecc_pending": ecc_pending();
      "ecc_dma_load": ecc_dma_load();
      "ecc_model": ecc_model();
      "ecc_qpp": ecc_qpp();
      "ecc_write_after_read": ecc_write_after_read();
      "ecc_check_toggle": ecc_check_toggle();
      "ecc_reset_write_back": ecc_reset_write_back();
      default: super.run_test(name, known);
    endcase
  endtask
endclass

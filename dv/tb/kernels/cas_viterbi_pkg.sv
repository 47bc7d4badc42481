// ============================================================================
// cas_viterbi_pkg.sv : tail-biting Viterbi kernel, blocks and checks
// ============================================================================
`timescale 1ns / 1ps

package cas_viterbi_pkg;
  import cas_isa_pkg::*;
  import cas_kernel_pkg::*;

  // --------------------------------------------------------------------------
  // DTCM layout
  // --------------------------------------------------------------------------
  localparam logic [31:0] TIME_BASE = 32'h0000_0100;
  localparam logic [31:0] BEST_ADDR = 32'h0000_0120;
  localparam logic [31:0] SOFT_BASE = 32'h0000_0400;
  localparam logic [31:0] DEC_BASE  = 32'h0000_0800;
  localparam logic [31:0] OUT_BASE  = 32'h0000_0C00;
  localparam logic [31:0] AREA_END  = 32'h0000_1000;
  localparam int          MAX_SIZE  = 128;
  localparam int          CRC_BITS  = 16;

  // Bundles between the two CYCLE reads of the ACS loop that are not steps:
  // the bundle of the first read and the loop setup
  localparam int  ACS_OVERHEAD             = 2;
  localparam real SCHEDULE_CYCLES_PER_STEP = 4.0;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  localparam int BANK_A  = 0;
  localparam int BANK_B  = 8;
  localparam int V_SPLAT = 16;

  localparam int R_STATE    = 1;
  localparam int R_DEC_LO   = 2;   // LS0 decision pointer, descriptor in r3
  localparam int R_DEC_HI   = 4;   // LS1 decision pointer, descriptor in r5
  localparam int R_SOFT_PTR = 6;   // soft-bit pointer, descriptor in r7
  localparam int R_SOFT_A   = 8;
  localparam int R_SOFT_B   = 9;
  localparam int R_TIME     = 10;  // r10 to r13
  localparam int R_ADDR     = 14;
  localparam int R_ZERO     = 15;
  localparam int R_DEC      = 16;  // r16 to r19, decisions of groups 0 to 3
  localparam int R_MAX      = 16;  // r16 to r23 after the ACS loop
  localparam int R_LANE     = 24;  // r24 to r31

  // Traceback
  localparam int R_STEP_PTR  = 2;
  localparam int R_OUT_PTR   = 3;
  localparam int R_OFFSET    = 4;
  localparam int R_WORD_ADDR = 5;
  localparam int R_WORD      = 6;
  localparam int R_CHOSEN    = 7;
  localparam int R_BIT       = 8;
  localparam int R_SHIFTED   = 9;

  // --------------------------------------------------------------------------
  // Test block
  // --------------------------------------------------------------------------
  class cas_viterbi_block;
    int          size;
    int          passes;
    bit          clean;
    logic [31:0] soft_words[$];
    logic [31:0] decisions [$];
    bit          bits      [$];

    function int steps();
      return size * passes;
    endfunction
  endclass

  // Reads a case file of the fixed-point model. Returns an empty string or
  // the reason the file was refused.
  function automatic string read_blocks(string path, output cas_viterbi_block blocks[$]);
    int               handle;
    string            line;
    string            tag;
    string            text;
    logic      [31:0] value;
    int               size;
    int               passes;
    int               clean;
    bit               ended = 0;
    cas_viterbi_block block = null;
    blocks.delete();
    handle = $fopen(path, "r");
    if (handle == 0) return $sformatf("cannot open %s", path);
    while (!ended && next_line(handle, line)) begin
      tag = line.substr(0, 1);
      if (tag == "s " && block != null && $sscanf(line, "s %h", value) == 1) begin
        block.soft_words.push_back(value);
      end else if (tag == "d " && block != null && $sscanf(line, "d %h", value) == 1) begin
        block.decisions.push_back(value);
      end else if (tag == "x " && block != null && $sscanf(line, "x %s", text) == 1) begin
        foreach (text[index]) block.bits.push_back(text[index] == "1");
        blocks.push_back(block);
        block = null;
      end else if ($sscanf(line, "block %d %d %d", size, passes, clean) == 3 && block == null)
      begin
        block        = new();
        block.size   = size;
        block.passes = passes;
        block.clean  = clean[0];
      end else if (line.substr(0, 2) == "end") begin
        ended = 1;
      end else begin
        $fclose(handle);
        return $sformatf("unparsed line in %s: %s", path, line);
      end
    end
    $fclose(handle);
    if (!ended || block != null) return $sformatf("%s ends inside a block", path);
    if (blocks.size() == 0) return $sformatf("no block in %s", path);
    foreach (blocks[index]) begin
      cas_viterbi_block entry = blocks[index];
      if (entry.size < 7 || entry.size > MAX_SIZE || entry.passes < 1 ||
          entry.soft_words.size() != entry.size || entry.decisions.size() != 2 * entry.size ||
          entry.bits.size() != entry.size || entry.steps() / 2 > 1023) begin
        return $sformatf("%s: block %0d has inconsistent sizes", path, index);
      end
    end
    return "";
  endfunction

  // CRC of D^16 + D^12 + D^5 + 1 over the block, parity bits last
  function automatic bit crc_passes(bit bits[$]);
    logic [15:0] register = '0;
    for (int index = 0; index < bits.size() - CRC_BITS; index++) begin
      bit feedback = register[15] ^ bits[index];
      register = {register[14:0], 1'b0};
      if (feedback) register ^= 16'h1021;
    end
    for (int index = 0; index < CRC_BITS; index++) begin
      if (bits[bits.size()-CRC_BITS+index] != register[15-index]) return 0;
    end
    return 1;
  endfunction

  // --------------------------------------------------------------------------
  // Kernel program
  // --------------------------------------------------------------------------
  // One trellis step from bank old_bank to bank new_bank. Its first bundle
  // loads the soft bits of the next step into next_soft, and its second
  // stores the decisions of groups 2 and 3 of the step before.
  function automatic void add_step(cas_prog prog, int old_bank, int new_bank, int soft_reg,
                                   int next_soft);
    prog.add(cas_enc::vvacs(new_bank, old_bank, soft_reg, R_DEC, 0));
    prog.add(cas_enc::m_circ_imm("LW", next_soft, R_SOFT_PTR, 1));
    prog.stop();

    prog.add(cas_enc::vvacs(new_bank + 2, old_bank + 1, soft_reg, R_DEC + 1, 1));
    prog.add(cas_enc::m_circ_imm("SH", R_DEC + 2, R_DEC_LO, 2));
    prog.add(cas_enc::m_circ_imm("SH", R_DEC + 3, R_DEC_HI, 2));
    prog.stop();

    prog.one(cas_enc::vvacs(new_bank + 4, old_bank + 2, soft_reg, R_DEC + 2, 2));

    prog.add(cas_enc::vvacs(new_bank + 6, old_bank + 3, soft_reg, R_DEC + 3, 3));
    prog.add(cas_enc::m_circ_imm("SH", R_DEC, R_DEC_LO, 2));
    prog.add(cas_enc::m_circ_imm("SH", R_DEC + 1, R_DEC_HI, 2));
    prog.stop();
  endfunction

  // The whole decode of one block. An odd step count starts with one step
  // from bank B, so the last pass always ends in bank A.
  function automatic cas_prog kernel_program(cas_viterbi_block block);
    cas_prog     prog = new();
    int          steps = block.steps();
    bit          odd = steps[0];
    logic [31:0] last_step = DEC_BASE + 32'(8 * (block.size - 1));
    logic [31:0] dec_desc = {16'(8 * block.size), DEC_BASE[15:0]};

    prog.one(cas_enc::csrr(R_TIME, cas_pkg::CSR_CYCLE));

    // Circular buffers
    prog.li(R_SOFT_PTR, SOFT_BASE);
    prog.li(R_SOFT_PTR + 1, {16'(4 * block.size), SOFT_BASE[15:0]});
    prog.li(R_DEC_LO, last_step + 32'd4);
    prog.li(R_DEC_LO + 1, dec_desc);
    prog.li(R_DEC_HI, last_step + 32'd6);
    prog.li(R_DEC_HI + 1, dec_desc);
    prog.one(cas_enc::m_circ_imm("LW", odd ? R_SOFT_B : R_SOFT_A, R_SOFT_PTR, 1));

    // Metrics start at zero
    for (int index = 0; index < 16; index += 2) begin
      prog.add(cas_enc::vmovi(0, index, 0));
      prog.add(cas_enc::vmovi(1, index + 1, 0));
      prog.stop();
    end

    // ACS loop
    prog.one(cas_enc::csrr(R_TIME + 1, cas_pkg::CSR_CYCLE));
    if (odd) add_step(prog, BANK_B, BANK_A, R_SOFT_B, R_SOFT_A);
    prog.add_ref(cas_enc::loopi(0, 0, steps / 2, 0), "acs_end", FIX_END);
    prog.stop();
    add_step(prog, BANK_A, BANK_B, R_SOFT_A, R_SOFT_B);
    add_step(prog, BANK_B, BANK_A, R_SOFT_B, R_SOFT_A);
    prog.label("acs_end");
    prog.one(cas_enc::csrr(R_TIME + 2, cas_pkg::CSR_CYCLE));
    prog.add(cas_enc::m_circ_imm("SH", R_DEC + 2, R_DEC_LO, 2));
    prog.add(cas_enc::m_circ_imm("SH", R_DEC + 3, R_DEC_HI, 2));
    prog.stop();

    // Metrics relative to state 0, wrapping
    prog.one(cas_enc::v1("VSPLAT", V_SPLAT, BANK_A, 0, 0));
    for (int reg_index = 0; reg_index < 8; reg_index += 2) begin
      prog.add(cas_enc::v0("VSUB", BANK_A + reg_index, BANK_A + reg_index, V_SPLAT));
      prog.add(cas_enc::v1("VSUB", BANK_A + reg_index + 1, BANK_A + reg_index + 1, V_SPLAT));
      prog.stop();
    end

    // Largest metric and its lowest lane in each register
    for (int reg_index = 0; reg_index < 8; reg_index++) begin
      prog.add(cas_enc::v0("VRMAX", R_MAX + reg_index, BANK_A + reg_index, 0));
      prog.add(cas_enc::v1("VRMAXI", R_LANE + reg_index, BANK_A + reg_index, 0));
      prog.stop();
    end

    // The key 64 * metric - state orders by metric, then by lowest state
    for (int reg_index = 0; reg_index < 8; reg_index++) begin
      prog.one(cas_enc::i("SLLI", R_MAX + reg_index, R_MAX + reg_index, 6));
      prog.one(cas_enc::r("SUB", R_MAX + reg_index, R_MAX + reg_index, R_LANE + reg_index));
      if (reg_index > 0) begin
        prog.one(cas_enc::i("ADDI", R_MAX + reg_index, R_MAX + reg_index, -8 * reg_index));
      end
    end
    for (int reg_index = 1; reg_index < 8; reg_index++) begin
      prog.one(cas_enc::r("MAX", R_MAX, R_MAX, R_MAX + reg_index));
    end
    prog.one(cas_enc::u("MOVI", R_ZERO, 0));
    prog.one(cas_enc::r("SUB", R_STATE, R_ZERO, R_MAX));
    prog.one(cas_enc::i("ANDI", R_STATE, R_STATE, 63));
    prog.li(R_ADDR, BEST_ADDR);
    prog.one(cas_enc::m_imm("SW", R_STATE, R_ADDR, 0));

    // Traceback through the decisions of the last pass. Bit 5 of the state
    // before a step is the decision just read, so the next word's address is
    // formed from that bit alone, which shortens the loop's dependency chain.
    prog.li(R_STEP_PTR, last_step);
    prog.li(R_OUT_PTR, OUT_BASE + 32'(block.size - 1));
    prog.one(cas_enc::i("SRLI", R_WORD, R_STATE, 3));
    prog.one(cas_enc::i("ANDI", R_WORD, R_WORD, 4));
    prog.one(cas_enc::r("ADD", R_WORD_ADDR, R_STEP_PTR, R_WORD));
    prog.one(cas_enc::i("ADDI", R_SHIFTED, R_STATE, 0));
    prog.one(cas_enc::u("MOVI", R_OFFSET, 0));
    prog.add_ref(cas_enc::loopi(0, 0, block.size, 0), "traceback_end", FIX_END);
    prog.stop();
    prog.add(cas_enc::i("SLLI", R_CHOSEN, R_OFFSET, 3));
    prog.add(cas_enc::m_imm("LW", R_WORD, R_WORD_ADDR, 0));
    prog.stop();
    prog.one(cas_enc::r("OR", R_STATE, R_SHIFTED, R_CHOSEN));
    prog.one(cas_enc::i("ANDI", R_BIT, R_STATE, 1));
    prog.add(cas_enc::i("SRLI", R_SHIFTED, R_STATE, 1));
    prog.add(cas_enc::m_imm("SB", R_BIT, R_OUT_PTR, -1));
    prog.stop();
    prog.one(cas_enc::r("SRL", R_WORD, R_WORD, R_STATE));
    prog.one(cas_enc::i("ADDI", R_STEP_PTR, R_STEP_PTR, -8));
    prog.one(cas_enc::i("SLLI", R_WORD, R_WORD, 2));
    prog.one(cas_enc::i("ANDI", R_OFFSET, R_WORD, 4));
    prog.one(cas_enc::r("ADD", R_WORD_ADDR, R_STEP_PTR, R_OFFSET));
    prog.label("traceback_end");

    // Cycle stamps
    prog.one(cas_enc::csrr(R_TIME + 3, cas_pkg::CSR_CYCLE));
    prog.li(R_ADDR, TIME_BASE);
    prog.one(cas_enc::m_imm("SD", R_TIME, R_ADDR, 1));
    prog.one(cas_enc::m_imm("SD", R_TIME + 2, R_ADDR, 1));

    end_program(prog);
    return prog;
  endfunction

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  // Compares the decision words and the decoded bytes read back with the
  // fixed-point model and checks the CRC of clean blocks. Returns the number
  // of failed checks.
  function automatic int check_block(string name, cas_viterbi_block block,
                                     logic [31:0] decisions[$], logic [31:0] out_words[$],
                                     inout int checks);
    int wrong_words = 0;
    int wrong_bits = 0;
    int failed = 0;
    bit bits[$];
    string verdict;
    foreach (block.decisions[index]) begin
      checks++;
      if (decisions[index] !== block.decisions[index]) begin
        wrong_words++;
        if (wrong_words <= 4) begin
          $display("[ERROR] %s: decision word %0d (step %0d) read %08h, fixed-point model %08h",
                   name, index, index / 2, decisions[index], block.decisions[index]);
        end
      end
    end
    for (int k = 0; k < block.size; k++) begin
      logic [7:0] value = out_words[k/4][8*(k%4)+:8];
      bits.push_back(value[0]);
      checks++;
      if (value !== {7'd0, block.bits[k]}) begin
        wrong_bits++;
        if (wrong_bits <= 4) begin
          $display("[ERROR] %s: decoded bit %0d read %02h, fixed-point model %0d", name, k, value,
                   block.bits[k]);
        end
      end
    end
    failed = (wrong_words > 0) + (wrong_bits > 0);
    checks++;
    if (block.clean && !crc_passes(bits)) begin
      $display("[ERROR] %s: the decoded bits of a clean block fail the CRC", name);
      failed++;
    end
    verdict = crc_passes(bits) ? "passes" : "fails";
    $display("%s: K %0d, %0d passes, %0d of %0d decision words and %0d of %0d bits match, CRC %s",
             name, block.size, block.passes, block.decisions.size() - wrong_words,
             block.decisions.size(), block.size - wrong_bits, block.size, verdict);
    return failed;
  endfunction
endpackage

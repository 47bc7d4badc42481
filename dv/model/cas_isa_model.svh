// ============================================================================
// cas_isa_model.svh : bundle-level ISA reference model
// ============================================================================

// ----------------------------------------------------------------------------
// Commit record of one bundle
// ----------------------------------------------------------------------------
typedef struct {
  int           addr;
  logic [127:0] data;
  bit           any_value;
  // Other values the write may carry, for a TRAP_TVAL read after a
  // DATA_ERROR whose failing half depends on the order of two grants
  int           alts;
  logic [31:0]  alt      [4];
} reg_write_t;

typedef struct {
  bit          valid;
  bit          store;
  logic [31:0] addr;
  int          size;
  bit          control;
} access_t;

class cas_commit;
  logic            [31:0] pc;
  logic            [31:0] next_pc;
  bit                     commit;
  bit                     trap;
  bit                     double_fault;
  cas_pkg::cause_e        cause;
  logic            [31:0] tval;
  int                     syllables;
  reg_write_t             sw            [$];
  reg_write_t             vw            [$];
  reg_write_t             pw            [$];
  bit                     sticky_change;
  logic            [ 4:0] sticky;

  // Uncorrectable DTCM halves read by the bundle's accesses: the TRAP_TVAL
  // values its DATA_ERROR may carry, one for each request that failed, and
  // the STATUS.IE the bundle committed under
  bit                     data_error;
  logic            [31:0] error_tvals   [$];
  bit                     error_ie;
  logic            [ 5:0] error_kinds;

  // Interrupt entry, return and wait
  bit                     intr;
  logic            [ 4:0] irq_source;
  bit                     irq_pop;
  bit                     wfi;
  bit                     loop_end;

  // Coverage facts
  bit                     slot_used     [5];
  string                  names         [$];
  logic            [31:0] words         [$];
  access_t                access        [2];
  bit                     setup;
  bit                     setup_elem;
  logic            [31:0] setup_count;
  logic            [ 7:0] tail_mask;
  bit                     loop_back;
  bit                     in_loop;
  bit                     vvacs;
  logic            [15:0] vvacs_decisions;
  bit                     vvacs_wrap15;
  bit                     vvacs_wrap16;
  bit                     vvacs_compare_wrap;
  bit                     fft;
  logic            [ 3:0] fft_form;
  logic            [ 7:0] fft_mask;
  logic            [ 7:0] fft_clamp;
  logic            [ 7:0] fft_clamp_disabled;

  // QPP facts. The check number is 1 for MISALIGNED, 2 and 3 for QPP_FAULT
  // by range and by residue, 4 for the DTCM window and 5 for the MPU window.
  bit                     qpp;
  bit                     qpp_access;
  int                     qpp_check;
  bit                     qpp_no_lane;
  bit                     qpp_e_nonzero;
  bit                     qpp_h_varies;
  bit                     qpp_replaced;
  bit                     vextr_v0;

  // QPP syllables passed over by a taken branch (bit 0 an access, bit 1 a
  // setup, bit 2 a readback), and the active loops whose body holds the pc
  bit              [ 2:0] qpp_skipped;
  int                     loop_depth;

  function string describe();
    string text;
    text = $sformatf("pc %08h next %08h commit %0d trap %0d cause %0d", pc, next_pc, commit, trap,
                     cause);
    if (intr) text = {text, $sformatf(" interrupt %0d", irq_source)};
    foreach (names[index]) text = {text, " ", names[index]};
    foreach (sw[index])
    text = {text, $sformatf(" r%0d=%08h", sw[index].addr, sw[index].data[31:0])};
    foreach (vw[index]) text = {text, $sformatf(" v%0d=%032h", vw[index].addr, vw[index].data)};
    foreach (pw[index]) text = {text, $sformatf(" p%0d=%02h", pw[index].addr, pw[index].data[7:0])};
    return text;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Decoded syllable
// ----------------------------------------------------------------------------
typedef struct {
  logic [31:0] word;
  insn_t       entry;
  bit          defined;
  bit          legal;
  int          slot;
  logic [31:0] swrites;
  logic [31:0] vwrites;
  logic [7:0]  pwrites;
  int          rd;
  int          rs1;
  int          rs2;
  logic [11:0] imm12;
  logic [4:0]  vd;
  logic [4:0]  va;
  logic [4:0]  vb;
  logic [3:0]  f4;
  logic [2:0]  pred;
  int          amode;
  logic [6:0]  mode_bits;
  bit          qpp;
  int          engine;
} dec_t;

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------
class cas_isa_model;
  localparam int SLOT_S = 0;
  localparam int SLOT_LS0 = 1;
  localparam int SLOT_LS1 = 2;
  localparam int SLOT_V0 = 3;
  localparam int SLOT_V1 = 4;

  // Build
  bit            build_m;
  logic  [ 31:0] dtcm_size;

  // Registers
  logic  [ 31:0] r           [   32];
  logic  [127:0] v           [   32];
  logic  [  7:0] p           [    8];
  logic  [  4:0] sticky;
  logic  [ 31:0] pc;

  // Loops
  logic  [ 31:0] loop_start  [    2];
  logic  [ 31:0] loop_end    [    2];
  logic  [ 31:0] loop_count  [    2];
  bit            loop_active [    2];
  bit            loop_elem   [    2];

  // Privilege and traps
  bit            priv;
  logic  [  2:0] domain;
  bit            ie;
  bit            pie;
  bit            ppriv;
  logic  [  2:0] pdomain;
  logic  [ 31:0] epc;
  logic  [ 31:0] cause_reg;
  logic  [ 31:0] tval;
  logic  [ 31:0] tvec;
  logic  [ 31:0] scratch;
  bit            stopped;
  logic  [ 31:0] fault_addr;
  logic  [ 31:0] fault_synd;

  // MPU
  logic  [ 31:0] mpu_ctrl;
  logic  [ 31:0] rgn_base    [   16];
  logic  [ 31:0] rgn_limit   [   16];
  logic  [ 31:0] rgn_sup     [   16];
  logic  [ 31:0] rgn_user    [   16];

  // Interrupt controller. The external lines follow the bench's drive and
  // are kept across resets, because they belong to the devices.
  logic  [ 15:0] irq_lines;
  // The ECC source is the level of ECC_STATUS, which the model cannot see,
  // because it makes no DTCM error of its own. The bench sets it once a host
  // read has reported an error and clears it with its W1C write.
  logic          irq_ecc;
  logic  [ 25:0] irq_latched;
  logic  [ 25:0] irq_enable;
  logic  [ 31:0] irq_prio    [    4];
  logic  [  3:0] irq_level;
  logic  [  3:0] irq_stack   [    $];
  bit            waiting;
  bit            wfi_seen;

  // SYS registers the core may touch
  logic  [ 31:0] start_pc;
  logic  [ 31:0] hirq_enable;
  bit            doorbell;

  // QPP engines
  logic  [ 31:0] qpp_base    [    2];
  logic  [ 12:0] qpp_k       [    2];
  logic  [ 12:0] qpp_e       [    2];
  logic  [ 12:0] qpp_p       [    2] [8];
  logic  [ 12:0] qpp_h       [    2] [8];
  bit            qpp_replaced;

  // DTCM error correction (Interface Specification, section 9). dtcm holds
  // the stored data bits of every half and ecc_code its stored check bits,
  // so that a flip made by the bench shows in both. A corrected read repairs
  // the half at once, and ecc_repaired keeps the word it held before, because
  // the write-back may be dropped while its entry is full.
  bit            ecc_check;
  logic  [  6:0] ecc_code    [   ];
  logic  [ 38:0] ecc_repaired[int];
  bit            ecc_corrected_seen;
  bit            ecc_uncorrectable_seen;
  logic  [ 31:0] ecc_recent  [  $];
  logic  [ 31:0] ecc_bad     [  2] [$];
  logic  [ 31:0] tval_alts   [  $];

  // Memories
  logic  [  7:0] dtcm        [   ];
  bit            dtcm_known  [   ];
  bit            dtcm_touched[   ];
  logic  [ 31:0] itcm        [16384];

  // Code in system memory, fetched through the instruction cache while it is
  // enabled, and the code lines that answer a refill with a bus error
  logic  [ 31:0] ext_code    [logic [29:0]];
  bit            error_lines [logic [26:0]];
  bit            icache_enable;

  // Diagnostics
  int            bundles;
  string         warnings    [    $];

  // Cover facts of the VVACS or VFFT4 in the bundle being executed
  cas_commit     vvacs_facts;

  // Trellis of the constituent code
  int            trellis_next[    8] [2];
  int            trellis_par [    8] [2];

  function new(bit build_m = 1);
    this.build_m = build_m;
    dtcm_size    = build_m ? cas_pkg::DTCM_SIZE_M : cas_pkg::DTCM_SIZE_N;
    dtcm         = new[dtcm_size];
    dtcm_known   = new[dtcm_size];
    dtcm_touched = new[dtcm_size];
    ecc_code     = new[dtcm_size / 4];
    foreach (ecc_code[index]) ecc_code[index] = '0;
    foreach (itcm[index]) itcm[index] = 32'h0;
    irq_lines         = '0;
    irq_ecc           = 1'b0;
    for (int state = 0; state < 8; state++) begin
      for (int u = 0; u < 2; u++) begin
        int s1 = (state >> 2) & 1;
        int s2 = (state >> 1) & 1;
        int s3 = state & 1;
        int a = u ^ s2 ^ s3;
        trellis_par[state][u]  = a ^ s1 ^ s3;
        trellis_next[state][u] = 4 * a + 2 * s1 + s2;
      end
    end
    block_reset();
  endfunction

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  function void core_reset();
    foreach (r[index]) r[index] = '0;
    foreach (v[index]) v[index] = '0;
    foreach (p[index]) p[index] = '0;
    sticky = '0;
    for (int loop = 0; loop < 2; loop++) begin
      loop_start[loop]  = '0;
      loop_end[loop]    = '0;
      loop_count[loop]  = '0;
      loop_active[loop] = 0;
      loop_elem[loop]   = 0;
    end
    priv      = 1;
    domain    = '0;
    ie        = 0;
    pie       = 0;
    ppriv     = 0;
    pdomain   = '0;
    epc       = '0;
    cause_reg = '0;
    tval      = '0;
    tval_alts.delete();
    tvec      = '0;
    scratch   = '0;
    stopped   = 0;
    waiting   = 0;
    pc        = start_pc;
    qpp_reset();
    irq_reset();
  endfunction

  function void qpp_reset();
    for (int engine = 0; engine < cas_pkg::QPP_ENGINES; engine++) begin
      qpp_base[engine] = '0;
      qpp_k[engine]    = '0;
      qpp_e[engine]    = '0;
      for (int lane_index = 0; lane_index < 8; lane_index++) begin
        qpp_p[engine][lane_index] = '0;
        qpp_h[engine][lane_index] = '0;
      end
    end
    qpp_replaced = 0;
  endfunction

  function void irq_reset();
    irq_latched = '0;
    irq_enable  = '0;
    foreach (irq_prio[index]) irq_prio[index] = '0;
    irq_level = '0;
    irq_stack.delete();
  endfunction

  function void block_reset();
    irq_ecc  = 1'b0;
    mpu_ctrl = '0;
    foreach (rgn_base[index]) begin
      rgn_base[index]  = '0;
      rgn_limit[index] = '0;
      rgn_sup[index]   = '0;
      rgn_user[index]  = '0;
    end
    start_pc    = cas_pkg::ITCM_BASE;
    hirq_enable = '0;
    doorbell    = 0;
    fault_addr  = '0;
    fault_synd  = '0;
    ecc_check   = 0;
    icache_enable = 0;
    ecc_corrected_seen     = 0;
    ecc_uncorrectable_seen = 0;
    core_reset();
  endfunction

  // --------------------------------------------------------------------------
  // Memory access from the bench
  // --------------------------------------------------------------------------
  function void load_program(cas_prog prog);
    foreach (prog.words[index]) begin
      logic [31:0] addr = prog.base + 32'(4 * index);
      if (in_itcm(addr)) itcm[(addr-cas_pkg::ITCM_BASE)>>2] = prog.words[index];
      else ext_code[addr[31:2]] = prog.words[index];
    end
  endfunction

  function void set_dtcm_word(logic [31:0] addr, logic [31:0] data);
    for (int index = 0; index < 4; index++) begin
      dtcm[addr+index]       = data[8*index+:8];
      dtcm_known[addr+index] = 1;
    end
    ecc_encode_half(addr);
  endfunction

  function logic [31:0] get_dtcm_word(logic [31:0] addr);
    return {dtcm[addr+3], dtcm[addr+2], dtcm[addr+1], dtcm[addr]};
  endfunction

  function bit word_known(logic [31:0] addr);
    return dtcm_known[addr] && dtcm_known[addr+1] && dtcm_known[addr+2] && dtcm_known[addr+3];
  endfunction

  // --------------------------------------------------------------------------
  // DTCM code words
  // --------------------------------------------------------------------------
  function logic [38:0] ecc_word(logic [31:0] addr);
    logic [31:0] half = {addr[31:2], 2'b00};
    return {ecc_code[half>>2], get_dtcm_word(half)};
  endfunction

  function void ecc_encode_half(logic [31:0] addr);
    logic [38:0] word = cas_ecc_ref_pkg::ecc_encode(get_dtcm_word({addr[31:2], 2'b00}));
    ecc_code[addr>>2] = word[38:32];
  endfunction

  // A bit of the stored code word inverted by the bench
  function void ecc_flip(logic [31:0] addr, int bit_index);
    logic [31:0] half = {addr[31:2], 2'b00};
    logic [38:0] word = ecc_word(half);
    word[bit_index] = !word[bit_index];
    ecc_adopt(half, word);
  endfunction

  // The stored code word as the bench found it in the macro
  function void ecc_adopt(logic [31:0] addr, logic [38:0] word);
    logic [31:0] half = {addr[31:2], 2'b00};
    for (int index = 0; index < 4; index++) dtcm[half+index] = word[8*index+:8];
    ecc_code[half>>2] = word[38:32];
  endfunction

  function void ecc_note(logic [31:0] half);
    ecc_recent.push_back(half);
    if (ecc_recent.size() > 64) void'(ecc_recent.pop_front());
  endfunction

  // One half read by a request of the given slot, with the check on: a
  // corrected half is repaired, an uncorrectable one is listed for the slot.
  // Returns 0 for an uncorrectable half.
  function bit ecc_read_half(logic [31:0] addr, int slot);
    logic [31:0] half = {addr[31:2], 2'b00};
    logic [31:0] data;
    logic [ 6:0] syndrome;
    logic [38:0] stored_word = ecc_word(half);
    ecc_note(half);
    if (!ecc_check) return 1;
    case (cas_ecc_ref_pkg::ecc_decode(stored_word, data, syndrome))
      cas_ecc_ref_pkg::HALF_CORRECTED: begin
        ecc_corrected_seen = 1;
        if (!ecc_repaired.exists(int'(half >> 2))) ecc_repaired[int'(half>>2)] = stored_word;
        ecc_adopt(half, cas_ecc_ref_pkg::ecc_encode(data));
        return 1;
      end
      cas_ecc_ref_pkg::HALF_UNCORRECTABLE: begin
        ecc_uncorrectable_seen = 1;
        ecc_bad[slot].push_back(half);
        return 0;
      end
      default: return 1;
    endcase
  endfunction

  // Every half that holds one of the bytes, each once
  function void ecc_read_bytes(logic [31:0] bytes[$], int slot);
    bit seen[logic [31:0]];
    foreach (bytes[index]) begin
      logic [31:0] half = {bytes[index][31:2], 2'b00};
      if (seen.exists(half)) continue;
      seen[half] = 1;
      void'(ecc_read_half(half, slot));
    end
  endfunction

  // Byte writes of one bundle, gathered by half before they are made
  typedef struct {
    logic [3:0]  mask;
    logic [31:0] data;
    int          slot;
  } half_write_t;
  half_write_t half_writes[logic [31:0]];

  function void gather8(logic [31:0] addr, logic [7:0] data, int slot);
    logic [31:0] half = {addr[31:2], 2'b00};
    half_write_t entry;
    if (half_writes.exists(half)) entry = half_writes[half];
    else begin
      entry.mask = '0;
      entry.data = '0;
      entry.slot = slot;
    end
    entry.mask[addr[1:0]]         = 1'b1;
    entry.data[8*addr[1:0]+:8]    = data;
    half_writes[half]             = entry;
  endfunction

  // A whole half is written from the new bytes. A part of a half is a
  // read-modify-write, which leaves an uncorrectable half unwritten.
  function void flush_writes();
    foreach (half_writes[half]) begin
      half_write_t entry = half_writes[half];
      ecc_note(half);
      if (entry.mask != 4'hF && !ecc_read_half(half, entry.slot)) continue;
      for (int index = 0; index < 4; index++) begin
        if (entry.mask[index]) write8(half + 32'(index), entry.data[8*index+:8]);
      end
    end
    half_writes.delete();
  endfunction

  // Of several failing halves of one request, the lowest bank and then the
  // lower half
  static function logic [31:0] first_half(logic [31:0] halves[$]);
    logic [31:0] best = halves[0];
    foreach (halves[index]) begin
      if (halves[index][5:2] < best[5:2]) best = halves[index];
    end
    return best;
  endfunction

  // --------------------------------------------------------------------------
  // Lane helpers
  // --------------------------------------------------------------------------
  static function longint lane(logic [127:0] value, int index);
    return longint'($signed(value[16*index+:16]));
  endfunction

  static function longint sat(longint value, int bits, ref bit flag);
    longint high = (longint'(1) <<< (bits - 1)) - 1;
    longint low = -(longint'(1) <<< (bits - 1));
    if (value > high) begin
      flag = 1;
      return high;
    end
    if (value < low) begin
      flag = 1;
      return low;
    end
    return value;
  endfunction

  static function longint rnd(longint value, int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  static function logic [15:0] rev16(logic [15:0] value);
    logic [15:0] result;
    for (int index = 0; index < 16; index++) result[index] = value[15-index];
    return result;
  endfunction

  function logic [7:0] pred_value(int index);
    return (index == 0) ? 8'hFF : p[index];
  endfunction

  function logic [7:0] tail_mask(logic [31:0] addr);
    logic [7:0] mask = 8'hFF;
    for (int loop = 0; loop < 2; loop++) begin
      if (loop_active[loop] && loop_elem[loop] && loop_count[loop] < 8 &&
          addr >= loop_start[loop] && addr < loop_end[loop]) begin
        mask &= 8'((9'd1 << loop_count[loop][3:0]) - 9'd1);
      end
    end
    return mask;
  endfunction

  // --------------------------------------------------------------------------
  // MPU
  // --------------------------------------------------------------------------
  function bit mpu_byte_ok(logic [31:0] addr, int kind, bit sup, logic [2:0] dom);
    if (!mpu_ctrl[0]) return 1;
    for (int region = 0; region < 16; region++) begin
      logic [2:0] perm;
      if (!rgn_base[region][0]) continue;
      if (addr[31:6] < rgn_base[region][31:6] || addr[31:6] > rgn_limit[region][31:6]) continue;
      perm = sup ? rgn_sup[region][2:0] : 3'(rgn_user[region] >> (3 * dom));
      if (perm[kind]) return 1;
    end
    return 0;
  endfunction

  // One enabled region must hold the whole window and grant the access
  function bit mpu_window_ok(logic [31:0] first, logic [31:0] last, int kind, bit sup,
                             logic [2:0] dom);
    if (!mpu_ctrl[0]) return 1;
    for (int region = 0; region < 16; region++) begin
      logic [2:0] perm;
      if (!rgn_base[region][0]) continue;
      if (first[31:6] < rgn_base[region][31:6] || last[31:6] > rgn_limit[region][31:6]) continue;
      perm = sup ? rgn_sup[region][2:0] : 3'(rgn_user[region] >> (3 * dom));
      if (perm[kind]) return 1;
    end
    return 0;
  endfunction

  function bit in_itcm(logic [31:0] addr);
    return addr >= cas_pkg::ITCM_BASE && addr < cas_pkg::ITCM_BASE + cas_pkg::ITCM_SIZE;
  endfunction

  // Outside the block window, where code is fetched through the cache
  function bit in_system(logic [31:0] addr);
    return addr >= cas_pkg::WIN_SIZE;
  endfunction

  function bit code_readable(logic [31:0] addr);
    return in_itcm(addr) || (in_system(addr) && icache_enable);
  endfunction

  // A system word never written reads as the pattern of the memory model
  function logic [31:0] code_word(logic [31:0] addr);
    if (in_itcm(addr)) return itcm[(addr-cas_pkg::ITCM_BASE)>>2];
    if (ext_code.exists(addr[31:2])) return ext_code[addr[31:2]];
    return addr[2] ? (addr & ~32'h7) ^ 32'hC0DE_0000 : ~(addr & ~32'h7);
  endfunction

  function bit code_error(logic [31:0] addr);
    return !in_itcm(addr) && error_lines.exists(addr[31:5]);
  endfunction

  // --------------------------------------------------------------------------
  // Decode and bundle rules
  // --------------------------------------------------------------------------
  function dec_t decode(logic [31:0] word);
    dec_t d;
    d.word      = word;
    d.defined   = cas_isa_table::lookup(word[30:28], word[27:22], d.entry);
    d.legal     = d.defined;
    d.swrites   = '0;
    d.vwrites   = '0;
    d.pwrites   = '0;
    d.rd        = int'(word[21:17]);
    d.rs1       = int'(word[16:12]);
    d.rs2       = int'(word[11:7]);
    d.imm12     = word[11:0];
    d.vd        = word[21:17];
    d.va        = word[16:12];
    d.vb        = word[11:7];
    d.f4        = word[6:3];
    d.pred      = word[2:0];
    d.amode     = int'(word[11:10]);
    d.mode_bits = word[9:3];
    d.slot      = -1;
    d.qpp       = 0;
    d.engine    = int'(word[cas_pkg::QPP_ENGINE_BIT]);
    if (!d.defined) return d;
    if (d.entry.turbo && !build_m) d.legal = 0;
    case (d.entry.cls)
      3'd0: decode_scalar(d);
      3'd1: begin
        if (d.entry.fmt == FMT_Q) decode_qpp(d);
        else decode_ls(d);
      end
      default: decode_vector(d);
    endcase
    return d;
  endfunction

  function void decode_scalar(ref dec_t d);
    logic [31:0] w = d.word;
    string name = d.entry.name;
    case (d.entry.fmt)
      FMT_R: begin
        if (w[6:0] != 0) d.legal = 0;
        if (name == "NOP" || name == "RETT" || name == "WFI") begin
          if (w[21:0] != 0) d.legal = 0;
        end else if (name == "JR" || name == "CALLR") begin
          if (w[21:17] != 0 || w[11:7] != 0) d.legal = 0;
          if (name == "CALLR") d.swrites[31] = 1;
        end else begin
          d.swrites[d.rd] = 1;
        end
      end
      FMT_I: begin
        if (name == "TRAP") begin
          if (w[21:12] != 0) d.legal = 0;
        end else begin
          if ((name == "SLLI" || name == "SRLI" || name == "SRAI") && w[11:5] != 0) d.legal = 0;
          d.swrites[d.rd] = 1;
        end
      end
      FMT_U: begin
        if (name == "MOVHI" && w[16]) d.legal = 0;
        d.swrites[d.rd] = 1;
      end
      FMT_J: begin
        if (name == "CALL") d.swrites[31] = 1;
      end
      FMT_LR: begin
        if (w[19:17] != 0 || w[11:10] != 0) d.legal = 0;
      end
      FMT_C: begin
        logic [11:0] csr = w[11:0];
        if (name == "CSRR") begin
          if (w[16:12] != 0 || csr > 12'h001) d.legal = 0;
          d.swrites[d.rd] = 1;
        end else begin
          if (w[21:17] != 0 || csr != 12'h000) d.legal = 0;
        end
      end
      FMT_P: begin
        if (w[21:20] != 0 || w[16:15] != 0 || w[11:10] != 0 || w[6:0] != 0) d.legal = 0;
        d.pwrites[w[19:17]] = 1;
      end
      FMT_PMOV: begin
        if (w[21:20] != 0 || w[11:0] != 0) d.legal = 0;
        d.pwrites[w[19:17]] = 1;
      end
      FMT_PGET: begin
        if (w[16:15] != 0 || w[11:0] != 0) d.legal = 0;
        d.swrites[d.rd] = 1;
      end
      default: ;
    endcase
  endfunction

  function void decode_ls(ref dec_t d);
    logic [31:0] w = d.word;
    string name = d.entry.name;
    bit is_store = d.entry.op[3];
    bit is_vector = (name == "VLD" || name == "VST");
    bit is_pair = (name == "LD" || name == "SD");
    int reads;
    int rt = d.rd;
    int rb = d.rs1;
    case (d.amode)
      1, 3: if (w[4:3] != 0) d.legal = 0;
      2: if (w[3] != 0) d.legal = 0;
      default: ;
    endcase
    if (!is_vector && d.pred != 0) d.legal = 0;
    if (is_pair && rt[0]) d.legal = 0;
    reads = 1;
    if (d.amode == 2) reads++;
    if (d.amode == 1 || d.amode == 3 || (d.amode == 2 && !w[4])) reads++;
    if (is_store && !is_vector) reads += is_pair ? 2 : 1;
    if (reads > 3) d.legal = 0;
    d.swrites[rb] = 1;
    if (!is_store) begin
      if (is_vector) begin
        d.vwrites[rt] = 1;
      end else begin
        if (rt == rb || (is_pair && rt + 1 == rb)) d.legal = 0;
        d.swrites[rt] = 1;
        if (is_pair) d.swrites[(rt+1)%32] = 1;
      end
    end
  endfunction

  // QPP syllables write no base register. Bits 5:3 are zero in every form.
  function void decode_qpp(ref dec_t d);
    logic [31:0] w = d.word;
    string name = d.entry.name;
    d.qpp = 1;
    if (w[5:3] != 0) d.legal = 0;
    if (name != "VLDQ" && name != "VSTQ" && d.pred != 0) d.legal = 0;
    if (name == "QSETB") begin
      if (w[21:17] != 0) d.legal = 0;
      return;
    end
    if (w[16:7] != 0) d.legal = 0;
    case (name)
      "VLDQ", "QGETP", "QGETH": d.vwrites[d.vd] = 1;
      "QGETB": begin
        if (d.rd[0]) d.legal = 0;
        d.swrites[d.rd] = 1;
        d.swrites[(d.rd+1)%32] = 1;
      end
      default: ;
    endcase
  endfunction

  function void decode_vector(ref dec_t d);
    logic [31:0] w = d.word;
    string name = d.entry.name;
    int op = int'(d.entry.op);
    bit v0 = (d.entry.cls == 3'd2);
    if (op <= 8'h18) begin
      if ((name inside {"VABS", "VNEG", "VSHL", "VSRA", "VSRL", "VSHLS", "VBCAST", "VMOV",
                        "VRADD"}) && d.vb != 0)
        d.legal = 0;
      if (name == "VSEL" && d.f4 != 0) d.legal = 0;
      if (name inside {"VCMPEQ", "VCMPLT", "VCMPLE"}) begin
        if (d.vd[4:3] != 0) d.legal = 0;
        d.pwrites[d.vd[2:0]] = 1;
      end else if (name inside {"VRADD", "VRMAX", "VRMAXI"}) begin
        d.swrites[d.vd] = 1;
      end else begin
        d.vwrites[d.vd] = 1;
      end
      return;
    end
    if (v0) begin
      if (name == "VEXTR") begin
        if (d.f4[3] != 0) d.legal = 0;
        d.swrites[d.vd] = 1;
        return;
      end
      if (name == "VFFT4") begin
        if (d.vd[0] || d.va[0] || d.vb[0]) d.legal = 0;
        d.vwrites[d.vd] = 1;
        d.vwrites[(d.vd+1)%32] = 1;
        return;
      end
      if (name == "VVACS") begin
        if (d.vd[0] || d.va >= 5'd28 || d.pred[2]) d.legal = 0;
        d.vwrites[d.vd] = 1;
        d.vwrites[(d.vd+1)%32] = 1;
        d.swrites[16+int'(d.f4)] = 1;
        return;
      end
      if (name inside {"VMUL", "VMAC", "VMSU", "VCMUL", "VCMAC", "VCMULJ", "VCMACJ"}) begin
        if (d.vd[0]) d.legal = 0;
        d.vwrites[d.vd] = 1;
        d.vwrites[(d.vd+1)%32] = 1;
      end else begin
        if (name == "VRND" && (d.va[0] || d.vb != 0)) d.legal = 0;
        d.vwrites[d.vd] = 1;
      end
      return;
    end
    if (name inside {"VILV", "VDILV", "VCILV", "VCDILV"} && d.f4[3:1] != 0) d.legal = 0;
    if (name inside {"VROT", "VSPLAT", "VEXTR", "VINS"} && d.f4[3] != 0) d.legal = 0;
    if (name inside {"VUNPK8", "VUNPK6", "VUNPK4"} && d.vb[4:1] != 0) d.legal = 0;
    if (name == "VEXTR") d.swrites[d.vd] = 1;
    else d.vwrites[d.vd] = 1;
  endfunction

  // --------------------------------------------------------------------------
  // Control registers seen by the core
  // --------------------------------------------------------------------------
  // Returns 0 when the offset holds no register or the write is refused.
  function bit ctrl_access(logic [15:0] offset, bit write, logic [31:0] wdata,
                           output logic [31:0] rdata, input bit apply, output bit any_value);
    logic [ 3:0] page = offset[15:12];
    logic [11:0] reg_offset = offset[11:0];
    rdata     = '0;
    any_value = 0;
    case (page)
      cas_pkg::PAGE_SYS: begin
        case (reg_offset)
          cas_pkg::SYS_ID: begin
            rdata = cas_pkg::SYS_ID_VALUE;
            return !write;
          end
          cas_pkg::SYS_START_PC: begin
            rdata = start_pc;
            if (write && apply) start_pc = {wdata[31:2], 2'b00};
            return 1;
          end
          cas_pkg::SYS_HIRQ_ENABLE: begin
            rdata = hirq_enable;
            if (write && apply) hirq_enable = wdata & 32'h0000_3FF7;
            return 1;
          end
          cas_pkg::SYS_DOORBELL_H: begin
            if (write && apply && wdata[0]) doorbell = 1;
            return 1;
          end
          cas_pkg::SYS_DOORBELL_C: begin
            if (write && apply && wdata[0]) irq_latched[cas_pkg::IRQ_DOORBELL] = 1'b1;
            return 1;
          end
          cas_pkg::SYS_CTRL, cas_pkg::SYS_HIRQ_STATUS, cas_pkg::SYS_HOST_DOMAIN,
          cas_pkg::SYS_ECC_CTRL, cas_pkg::SYS_ECC_STATUS, cas_pkg::SYS_ECC_COUNT,
          cas_pkg::SYS_ECC_INJ_DATA, cas_pkg::SYS_ECC_INJ_CTRL: begin
            // Host-side state the model does not follow
            any_value = 1;
            return 1;
          end
          cas_pkg::SYS_ICACHE_CTRL: begin
            rdata = {31'd0, icache_enable};
            if (write && apply) icache_enable = wdata[0];
            return 1;
          end
          cas_pkg::SYS_ICACHE_INV, cas_pkg::SYS_ICACHE_INV_ADDR: begin
            // Invalidations have no architectural effect on unchanged memory
            return 1;
          end
          cas_pkg::SYS_ICACHE_HITS, cas_pkg::SYS_ICACHE_MISSES: begin
            any_value = 1;
            return 1;
          end
          cas_pkg::SYS_STATUS, cas_pkg::SYS_FAULT_ADDR, cas_pkg::SYS_FAULT_SYND,
          cas_pkg::SYS_ECC_ADDR, cas_pkg::SYS_ECC_INFO: begin
            any_value = 1;
            return !write;
          end
          default: begin
            if (reg_offset >= 12'h040 && reg_offset < 12'h060) begin
              any_value = 1;
              return 1;
            end
            return 0;
          end
        endcase
      end
      cas_pkg::PAGE_LOOP: begin
        int loop = int'(reg_offset[4]);
        if (reg_offset[11:5] != 0) return 0;
        case (reg_offset[3:0])
          4'h0: begin
            rdata = loop_start[loop];
            if (write && apply) loop_start[loop] = {wdata[31:2], 2'b00};
          end
          4'h4: begin
            rdata = loop_end[loop];
            if (write && apply) loop_end[loop] = {wdata[31:2], 2'b00};
          end
          4'h8: begin
            rdata = loop_count[loop];
            if (write && apply) loop_count[loop] = wdata;
          end
          default: begin
            rdata = {30'd0, loop_elem[loop], loop_active[loop]};
            if (write && apply) begin
              loop_active[loop] = wdata[0];
              loop_elem[loop]   = wdata[1];
            end
          end
        endcase
        return 1;
      end
      cas_pkg::PAGE_MPU: begin
        if (reg_offset == cas_pkg::MPU_CTRL) begin
          rdata = mpu_ctrl;
          if (write && apply) mpu_ctrl = {30'd0, mpu_ctrl[1] | wdata[1], wdata[0]};
          return 1;
        end
        if (reg_offset >= 12'h100 && reg_offset < 12'h200) begin
          int region = int'(reg_offset[7:4]);
          case (reg_offset[3:0])
            4'h0: begin
              rdata = rgn_base[region];
              if (write && apply) rgn_base[region] = wdata & 32'hFFFF_FFC1;
            end
            4'h4: begin
              rdata = rgn_limit[region];
              if (write && apply) rgn_limit[region] = wdata & 32'hFFFF_FFC0;
            end
            4'h8: begin
              rdata = rgn_sup[region];
              if (write && apply) rgn_sup[region] = wdata & 32'h7;
            end
            default: begin
              rdata = rgn_user[region];
              if (write && apply) rgn_user[region] = wdata & 32'h00FF_FFFF;
            end
          endcase
          return 1;
        end
        return 0;
      end
      cas_pkg::PAGE_TRAP: begin
        case (reg_offset)
          cas_pkg::TRAP_EPC: begin
            rdata = epc;
            if (write && apply) epc = {wdata[31:2], 2'b00};
          end
          cas_pkg::TRAP_CAUSE: begin
            rdata = cause_reg;
            if (write && apply) cause_reg = wdata & 32'h8000_001F;
          end
          cas_pkg::TRAP_TVAL: begin
            rdata = tval;
            if (write && apply) begin
              tval = wdata;
              tval_alts.delete();
            end
          end
          cas_pkg::TRAP_STATUS: begin
            rdata = status_value();
            if (write && apply) begin
              ie      = wdata[0];
              pie     = wdata[1];
              ppriv   = wdata[3];
              pdomain = wdata[10:8];
            end
          end
          cas_pkg::TRAP_TVEC: begin
            rdata = tvec;
            if (write && apply) tvec = {wdata[31:2], 2'b00};
          end
          cas_pkg::TRAP_DOMAIN: begin
            rdata = {29'd0, domain};
            if (write && apply) domain = wdata[2:0];
          end
          cas_pkg::TRAP_SCRATCH: begin
            rdata = scratch;
            if (write && apply) scratch = wdata;
          end
          default: return 0;
        endcase
        return 1;
      end
      cas_pkg::PAGE_IRQ: begin
        case (reg_offset)
          cas_pkg::IRQ_PENDING: begin
            rdata = {6'd0, irq_pending()};
            if (write && apply) irq_latched[24:16] &= ~wdata[24:16];
          end
          cas_pkg::IRQ_ENABLE: begin
            rdata = {6'd0, irq_enable};
            if (write && apply) irq_enable = wdata[25:0];
          end
          cas_pkg::IRQ_LEVEL: begin
            rdata = irq_level_value();
            return !write;
          end
          cas_pkg::IRQ_ACTIVE: begin
            rdata = irq_active();
            return !write;
          end
          default: begin
            int index = int'(reg_offset - cas_pkg::IRQ_PRIO) >> 2;
            if (reg_offset < cas_pkg::IRQ_PRIO || reg_offset > cas_pkg::IRQ_PRIO + 12'h00C)
              return 0;
            rdata = irq_prio[index];
            if (write && apply) irq_prio[index] = (index == 3) ? (wdata & 32'hFF) : wdata;
          end
        endcase
        return 1;
      end
      cas_pkg::PAGE_DMA: begin
        // Channel state runs on its own, so reads may return any value.
        // STATUS, CUR_DESC and ERR_ADDR are read only.
        if (reg_offset[11:8] != 0 || reg_offset[5:0] > 6'h18) return 0;
        any_value = 1;
        return !write || !(reg_offset[5:0] inside {6'h04, 6'h0C, 6'h10});
      end
      default: return 0;
    endcase
  endfunction

  function logic [31:0] status_value();
    return {21'd0, pdomain, 4'd0, ppriv, priv, pie, ie};
  endfunction

  // --------------------------------------------------------------------------
  // Interrupt controller
  // --------------------------------------------------------------------------
  function logic [25:0] irq_pending();
    return {irq_ecc, irq_latched[24:16], irq_lines};
  endfunction

  function logic [3:0] irq_priority(int source);
    return irq_prio[source/8][4*(source%8)+:4];
  endfunction

  function logic [31:0] irq_active();
    logic [15:0] active = '0;
    active[irq_level] = 1'b1;
    foreach (irq_stack[index]) active[irq_stack[index]] = 1'b1;
    return {16'd0, active[15:1], 1'b0};
  endfunction

  function logic [31:0] irq_level_value();
    logic [31:0] active = irq_active();
    return {20'd0, 4'($countones(active)), 4'd0, irq_level};
  endfunction

  // Sources that are pending in the given set, enabled and above the level
  function logic [25:0] irq_eligible(logic [25:0] pending);
    logic [25:0] eligible = '0;
    for (int source = 0; source < cas_pkg::IRQ_SOURCES; source++) begin
      eligible[source] = pending[source] && irq_enable[source] && irq_priority(source) > irq_level;
    end
    return eligible;
  endfunction

  // Highest priority wins, the lowest number breaks a tie
  function int irq_winner(logic [25:0] eligible);
    int best = -1;
    for (int source = 0; source < cas_pkg::IRQ_SOURCES; source++) begin
      if (eligible[source] && (best < 0 || irq_priority(source) > irq_priority(best)))
        best = source;
    end
    return best;
  endfunction

  // Whether the bundle at addr ends the body of an active loop
  function bit ends_loop(logic [31:0] addr);
    logic [31:0] fallthrough = addr;
    for (int index = 0; index < 5; index++) begin
      fallthrough += 4;
      if (!code_readable(addr + 32'(4 * index))) break;
      if (code_word(addr + 32'(4 * index))[31]) break;
    end
    for (int loop = 0; loop < 2; loop++) begin
      if (loop_active[loop] && loop_end[loop] == fallthrough) return 1;
    end
    return 0;
  endfunction

  // Whether the bundle at addr holds a QPP syllable
  function bit holds_qpp(logic [31:0] addr);
    for (int index = 0; index < 5; index++) begin
      logic [31:0] word;
      if (!code_readable(addr + 32'(4 * index))) break;
      word = code_word(addr + 32'(4 * index));
      if (word[30:28] == 3'd1 && word[27:25] == 3'b010) return 1;
      if (word[31]) break;
    end
    return 0;
  endfunction

  // QPP syllables from a branch's fall-through up to its forward target
  function logic [2:0] qpp_passed_over(logic [31:0] from, logic [31:0] to);
    logic [2:0] kinds = '0;
    for (logic [31:0] addr = from; addr < to && addr - from < 32'd1024; addr += 4) begin
      logic [31:0] word;
      if (!code_readable(addr)) break;
      word = code_word(addr);
      if (word[30:28] != 3'd1 || word[27:25] != 3'b010) continue;
      if (word[24:22] < 3'd2) kinds[0] = 1;
      else if (word[24:22] < 3'd5) kinds[1] = 1;
      else kinds[2] = 1;
    end
    return kinds;
  endfunction

  // Entry in place of the bundle at pc, or of the next bundle after a WFI
  function cas_commit interrupt(int source);
    cas_commit rec = new();
    rec.pc         = pc;
    rec.commit     = 0;
    rec.trap       = 1;
    rec.intr       = 1;
    rec.irq_source = 5'(source);
    rec.cause      = cas_pkg::CAUSE_NONE;
    rec.tval       = pc;
    rec.tail_mask  = tail_mask(pc);
    rec.in_loop    = (rec.tail_mask != 8'hFF);
    rec.loop_end   = ends_loop(pc);
    qpp_replaced   = holds_qpp(pc);
    bundles++;
    epc       = pc;
    cause_reg = {1'b1, 26'd0, 5'(source)};
    tval      = pc;
    tval_alts.delete();
    ppriv     = priv;
    pie       = ie;
    pdomain   = domain;
    ie        = 0;
    priv      = 1;
    waiting   = 0;
    irq_stack.push_back(irq_level);
    irq_level   = irq_priority(source);
    pc          = tvec;
    rec.next_pc = tvec;
    return rec;
  endfunction

  // --------------------------------------------------------------------------
  // Trap entry
  // --------------------------------------------------------------------------
  function void take_trap(cas_commit rec, cas_pkg::cause_e code, logic [31:0] value,
                          logic [31:0] return_pc);
    rec.trap  = 1;
    rec.cause = code;
    rec.tval  = value;
    if (code != cas_pkg::CAUSE_TRAP && !ie) begin
      rec.double_fault = 1;
      stopped          = 1;
      fault_addr       = rec.pc;
      fault_synd       = {1'b1, 18'd0, cause_reg[4:0], 3'd0, 5'(code)};
      rec.next_pc      = rec.pc;
      return;
    end
    epc         = return_pc;
    cause_reg   = {27'd0, 5'(code)};
    tval        = value;
    tval_alts.delete();
    ppriv       = priv;
    pie         = ie;
    pdomain     = domain;
    ie          = 0;
    priv        = 1;
    pc          = tvec;
    rec.next_pc = tvec;
  endfunction

  // --------------------------------------------------------------------------
  // One bundle
  // --------------------------------------------------------------------------
  function cas_commit step();
    cas_commit rec = new();
    logic [31:0] words[5];
    dec_t syl[5];
    int count;
    bit stop_found;
    bit fetch_fault;
    bit fetch_error;
    bit illegal;
    logic [7:0] tmask;
    logic [31:0] fallthrough;

    rec.pc     = pc;
    rec.cause  = cas_pkg::CAUSE_NONE;
    rec.commit = 0;
    if (stopped) return null;
    rec.qpp_replaced = qpp_replaced;
    qpp_replaced     = 0;
    bundles++;
    waiting = 0;

    // Fetch up to the stop bit
    count       = 0;
    stop_found  = 0;
    fetch_fault = 0;
    fetch_error = 0;
    for (int index = 0; index < 5; index++) begin
      logic [31:0] addr = pc + 32'(4 * index);
      // The first denied or failed syllable in address order gives the cause
      if (!code_readable(addr) || !mpu_byte_ok(addr, 2, priv, domain)) begin
        fetch_fault = !fetch_error;
        break;
      end
      // A line whose refill failed reaches the bundle as words with no stop bit
      if (code_error(addr)) begin
        fetch_error  = 1;
        words[index] = '0;
      end else begin
        words[index] = code_word(addr);
      end
      rec.words.push_back(words[index]);
      count++;
      if (words[index][31]) begin
        stop_found = 1;
        break;
      end
    end
    rec.syllables = count;
    fallthrough   = pc + 32'(4 * count);
    if (fetch_fault) begin
      take_trap(rec, cas_pkg::CAUSE_FETCH_FAULT, pc, pc);
      return rec;
    end
    if (fetch_error) begin
      take_trap(rec, cas_pkg::CAUSE_FETCH_ERROR, pc, pc);
      return rec;
    end

    // Bundle rules
    illegal = !stop_found;
    begin
      int ls_count = 0;
      logic [31:0] sw_seen = '0;
      logic [31:0] vw_seen = '0;
      logic [7:0] pw_seen = '0;
      bit s_seen = 0, v0_seen = 0, v1_seen = 0;
      int qpp_accesses = 0;
      bit other_memory = 0;
      bit engine_seen[2] = '{0, 0};
      for (int index = 0; index < count; index++) begin
        syl[index] = decode(words[index]);
        rec.names.push_back(syl[index].defined ? syl[index].entry.name : "?");
        if (!syl[index].legal) illegal = 1;
        case (words[index][30:28])
          3'd0: begin
            if (s_seen) illegal = 1;
            s_seen = 1;
            syl[index].slot = SLOT_S;
          end
          3'd1: begin
            if (ls_count == 2) illegal = 1;
            syl[index].slot = (ls_count == 0) ? SLOT_LS0 : SLOT_LS1;
            ls_count++;
          end
          3'd2: begin
            if (v0_seen) illegal = 1;
            v0_seen = 1;
            syl[index].slot = SLOT_V0;
          end
          3'd3: begin
            if (v1_seen) illegal = 1;
            v1_seen = 1;
            syl[index].slot = SLOT_V1;
          end
          default: illegal = 1;
        endcase
        if (syl[index].slot >= 0) rec.slot_used[syl[index].slot] = 1;
        if ((sw_seen & syl[index].swrites) != 0) illegal = 1;
        if ((vw_seen & syl[index].vwrites) != 0) illegal = 1;
        if ((pw_seen & syl[index].pwrites) != 0) illegal = 1;
        sw_seen |= syl[index].swrites;
        vw_seen |= syl[index].vwrites;
        pw_seen |= syl[index].pwrites;

        // One gather or scatter alone in the load-store slots, one syllable an engine
        if (syl[index].defined && syl[index].entry.cls == 3'd1) begin
          if (syl[index].qpp) begin
            rec.qpp = 1;
            if (syl[index].entry.name inside {"VLDQ", "VSTQ"}) begin
              qpp_accesses++;
              rec.qpp_access = 1;
            end
            if (engine_seen[syl[index].engine]) illegal = 1;
            engine_seen[syl[index].engine] = 1;
          end else begin
            other_memory = 1;
          end
        end
        if (syl[index].legal && syl[index].defined) begin
          if (syl[index].entry.name inside {"LOOPI", "LOOPR"}) begin
            logic [31:0] end_addr = pc + 32'(4 * int'(words[index][9:0]));
            if (end_addr <= fallthrough) illegal = 1;
          end
        end
      end
      if (qpp_accesses > 1 || (qpp_accesses == 1 && other_memory)) illegal = 1;
    end
    if (illegal) begin
      take_trap(rec, cas_pkg::CAUSE_ILLEGAL, pc, pc);
      return rec;
    end

    tmask         = tail_mask(pc);
    rec.tail_mask = tmask;
    rec.in_loop   = (tmask != 8'hFF);
    for (int loop = 0; loop < 2; loop++) begin
      if (loop_active[loop] && loop_start[loop] <= pc && pc < loop_end[loop]) rec.loop_depth++;
    end
    return execute(rec, syl, count, tmask, fallthrough);
  endfunction

  // --------------------------------------------------------------------------
  // Execution of a legal bundle
  // --------------------------------------------------------------------------
  typedef struct {
    bit              active;
    dec_t            d;
    logic [31:0]     addr;
    logic [31:0]     new_base;
    int              size;
    bit              store;
    bit              vector;
    bit              accesses;
    bit              control;
    logic [31:0]     first;
    logic [31:0]     last;
    logic [7:0]      mask;
    cas_pkg::cause_e fault;
    bit              qpp;
    int              qpp_check;
    logic [31:0]     lane_addr [8];
  } ls_t;

  function cas_commit execute(cas_commit rec, dec_t syl[5], int count, logic [7:0] tmask,
                              logic [31:0] fallthrough);
    ls_t ls[2];
    int ls_index;
    cas_pkg::cause_e best;
    logic [31:0] best_tval;
    bit priv_fault;
    bit taken;
    logic [31:0] target;
    bit rett;
    bit trap_syl;
    logic [11:0] trap_value;
    bit setup;
    int setup_loop;
    bit setup_elem;
    logic [31:0] setup_count;
    logic [31:0] setup_end;
    logic [4:0] flags;
    bit csrw;
    logic [4:0] csrw_value;
    reg_write_t sw_list[$];
    reg_write_t vw_list[$];
    reg_write_t pw_list[$];
    bit ctrl_write;
    logic [15:0] ctrl_offset;
    logic [31:0] ctrl_wdata;
    bit mpu_write;
    bit nest_fault;
    logic [31:0] cause_before;
    bit ie_before;

    cause_before = cause_reg;
    ie_before    = ie;
    flags        = '0;
    nest_fault   = 0;
    wfi_seen     = 0;
    csrw         = 0;
    taken        = 0;
    rett         = 0;
    trap_syl     = 0;
    setup        = 0;
    priv_fault   = 0;
    ctrl_write   = 0;
    mpu_write    = 0;
    ls_index     = 0;
    ls[0].active = 0;
    ls[1].active = 0;

    // Address generation and checks
    for (int index = 0; index < count; index++) begin
      if (syl[index].slot == SLOT_LS0 || syl[index].slot == SLOT_LS1) begin
        ls_t a;
        a.active = 1;
        a.d      = syl[index];
        address_check(a, tmask);
        ls[ls_index] = a;
        ls_index++;
      end
      if (syl[index].slot == SLOT_S && !priv &&
          (syl[index].entry.name == "RETT" || syl[index].entry.name == "WFI"))
        priv_fault = 1;
    end

    // RETT of an interrupt with nothing to pop. The check and the pop both
    // use TRAP_CAUSE as it stood before the bundle, whatever the bundle's own
    // store writes there.
    for (int index = 0; index < count; index++) begin
      if (syl[index].slot == SLOT_S && syl[index].entry.name == "RETT" && priv &&
          cause_before[31] && irq_stack.size() == 0)
        nest_fault = 1;
    end

    // Cause in priority order
    best      = cas_pkg::CAUSE_NONE;
    best_tval = pc;
    if (priv_fault) best = cas_pkg::CAUSE_PRIVILEGED;
    begin
      cas_pkg::cause_e order[8] = '{
          cas_pkg::CAUSE_PRIVILEGED,
          cas_pkg::CAUSE_NEST_FAULT,
          cas_pkg::CAUSE_MISALIGNED,
          cas_pkg::CAUSE_QPP_FAULT,
          cas_pkg::CAUSE_LOAD_FAULT,
          cas_pkg::CAUSE_STORE_FAULT,
          cas_pkg::CAUSE_MMIO_FAULT,
          cas_pkg::CAUSE_MPU_CONFLICT
      };
      bit both_control = ls[0].active && ls[1].active && ls[0].control && ls[1].control &&
          ls[0].fault == cas_pkg::CAUSE_NONE && ls[1].fault == cas_pkg::CAUSE_NONE;
      for (int slot = 0; slot < 2; slot++) begin
        if (ls[slot].active && ls[slot].control && ls[slot].store &&
            ls[slot].fault == cas_pkg::CAUSE_NONE && ls[slot].addr[15:12] == cas_pkg::PAGE_MPU)
          mpu_write = 1;
      end
      if (best == cas_pkg::CAUSE_NONE) begin
        foreach (order[rank]) begin
          for (int slot = 0; slot < 2; slot++) begin
            if (best == cas_pkg::CAUSE_NONE && ls[slot].active && ls[slot].fault == order[rank])
            begin
              best      = order[rank];
              best_tval = (order[rank] == cas_pkg::CAUSE_PRIVILEGED) ? pc : ls[slot].addr;
              if (ls[slot].qpp) rec.qpp_check = ls[slot].qpp_check;
            end
          end
          if (best == cas_pkg::CAUSE_NONE && order[rank] == cas_pkg::CAUSE_NEST_FAULT &&
              nest_fault) begin
            best      = cas_pkg::CAUSE_NEST_FAULT;
            best_tval = pc;
          end
          if (best == cas_pkg::CAUSE_NONE && order[rank] == cas_pkg::CAUSE_MMIO_FAULT &&
              both_control) begin
            best      = cas_pkg::CAUSE_MMIO_FAULT;
            best_tval = ls[0].addr;
          end
          if (best == cas_pkg::CAUSE_NONE && order[rank] == cas_pkg::CAUSE_MPU_CONFLICT &&
              mpu_write) begin
            // Both syllables take part, so TVAL follows the LS0-first rule
            for (int slot = 0; slot < 2; slot++) begin
              if (best == cas_pkg::CAUSE_NONE && ls[slot].active && ls[slot].accesses &&
                  !ls[slot].control) begin
                best      = cas_pkg::CAUSE_MPU_CONFLICT;
                best_tval = ls[0].addr;
              end
            end
          end
        end
      end
    end
    if (best != cas_pkg::CAUSE_NONE) begin
      // Misaligned accesses are recorded although the bundle commits nothing,
      // because no committed access can hit the misaligned offsets.
      if (best == cas_pkg::CAUSE_MISALIGNED) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (ls[slot].active && ls[slot].fault == cas_pkg::CAUSE_MISALIGNED && !ls[slot].qpp) begin
            rec.access[slot].valid   = 1;
            rec.access[slot].store   = ls[slot].store;
            rec.access[slot].addr    = ls[slot].addr;
            rec.access[slot].size    = ls[slot].size;
            rec.access[slot].control = 0;
          end
        end
      end
      take_trap(rec, best, best_tval, pc);
      return rec;
    end

    // Every syllable reads the old state
    vvacs_facts = new();
    for (int index = 0; index < count; index++) begin
      dec_t d = syl[index];
      case (d.slot)
        SLOT_S:
        exec_scalar(d, rec, fallthrough, sw_list, pw_list, flags, csrw, csrw_value, taken, target,
                    rett, trap_syl, trap_value, setup, setup_loop, setup_elem, setup_count,
                    setup_end);
        SLOT_V0, SLOT_V1: exec_vector(d, tmask, sw_list, vw_list, pw_list, flags);
        default: ;
      endcase
    end
    ecc_bad[0].delete();
    ecc_bad[1].delete();
    for (int slot = 0; slot < 2; slot++) begin
      if (ls[slot].active && ls[slot].qpp) begin
        exec_qpp(ls[slot], rec, sw_list, vw_list, slot);
      end else if (ls[slot].active) begin
        exec_load(ls[slot], rec, sw_list, vw_list, slot);
        rec.access[slot].valid   = ls[slot].accesses;
        rec.access[slot].store   = ls[slot].store;
        rec.access[slot].addr    = ls[slot].addr;
        rec.access[slot].size    = ls[slot].size;
        rec.access[slot].control = ls[slot].control;
        if (ls[slot].control && ls[slot].store) begin
          ctrl_write  = 1;
          ctrl_offset = ls[slot].addr[15:0];
          ctrl_wdata  = r[ls[slot].d.rd];
        end
      end
    end

    rec.vvacs              = vvacs_facts.vvacs;
    rec.vvacs_decisions    = vvacs_facts.vvacs_decisions;
    rec.vvacs_wrap15       = vvacs_facts.vvacs_wrap15;
    rec.vvacs_wrap16       = vvacs_facts.vvacs_wrap16;
    rec.vvacs_compare_wrap = vvacs_facts.vvacs_compare_wrap;
    rec.fft                = vvacs_facts.fft;
    rec.fft_form           = vvacs_facts.fft_form;
    rec.fft_mask           = vvacs_facts.fft_mask;
    rec.fft_clamp          = vvacs_facts.fft_clamp;
    rec.fft_clamp_disabled = vvacs_facts.fft_clamp_disabled;
    rec.vextr_v0           = vvacs_facts.vextr_v0;

    // Stores, LS0 first so that LS1 bytes win
    for (int slot = 0; slot < 2; slot++) begin
      if (ls[slot].active && ls[slot].store && ls[slot].accesses && !ls[slot].control &&
          !ls[slot].qpp) begin
        exec_store(ls[slot], slot);
      end
    end
    flush_writes();
    data_errors(rec, ls, ie_before);

    // Register writes
    foreach (sw_list[index]) r[sw_list[index].addr] = sw_list[index].data[31:0];
    foreach (vw_list[index]) v[vw_list[index].addr] = vw_list[index].data;
    foreach (pw_list[index]) begin
      if (pw_list[index].addr != 0) p[pw_list[index].addr] = pw_list[index].data[7:0];
    end
    foreach (sw_list[index]) rec.sw.push_back(sw_list[index]);
    foreach (vw_list[index]) rec.vw.push_back(vw_list[index]);
    foreach (pw_list[index]) begin
      if (pw_list[index].addr != 0) rec.pw.push_back(pw_list[index]);
    end

    // Sticky flags
    begin
      logic [4:0] next_sticky = (csrw ? csrw_value : sticky) | flags;
      rec.sticky_change = (next_sticky != sticky);
      sticky            = next_sticky;
      rec.sticky        = sticky;
    end

    // Control-register write at commit
    if (ctrl_write) begin
      logic [31:0] unused;
      bit any_value;
      void'(ctrl_access(ctrl_offset, 1, ctrl_wdata, unused, 1, any_value));
    end

    rec.commit = 1;

    // Next bundle
    if (trap_syl) begin
      pc = fallthrough;
      take_trap(rec, cas_pkg::CAUSE_TRAP, {{20{trap_value[11]}}, trap_value}, fallthrough);
      return rec;
    end
    if (wfi_seen) begin
      waiting = 1;
      rec.wfi = 1;
    end
    if (rett) begin
      pc     = epc;
      priv   = ppriv;
      ie     = pie;
      domain = pdomain;
      if (cause_before[31]) begin
        irq_level   = irq_stack.pop_back();
        rec.irq_pop = 1;
      end
    end else if (taken) begin
      pc              = target;
      rec.qpp_skipped = qpp_passed_over(fallthrough, target);
    end else if (setup) begin
      loop_start[setup_loop]  = fallthrough;
      loop_end[setup_loop]    = setup_end;
      loop_count[setup_loop]  = setup_count;
      loop_elem[setup_loop]   = setup_elem;
      loop_active[setup_loop] = (setup_count != 0);
      rec.setup               = 1;
      rec.setup_elem          = setup_elem;
      rec.setup_count         = setup_count;
      pc                      = (setup_count != 0) ? fallthrough : setup_end;
    end else begin
      pc = fallthrough;
      for (int loop = 1; loop >= 0; loop--) begin
        if (loop_active[loop] && fallthrough == loop_end[loop]) begin
          logic [31:0] step_size = loop_elem[loop] ? 32'd8 : 32'd1;
          if (loop_count[loop] > step_size) begin
            loop_count[loop] -= step_size;
            pc = loop_start[loop];
            rec.loop_back = 1;
            break;
          end
          loop_count[loop]  = '0;
          loop_active[loop] = 0;
        end
      end
    end
    rec.next_pc = pc;
    return rec;
  endfunction

  // --------------------------------------------------------------------------
  // DATA_ERROR (Instruction Set, section 9.7)
  // --------------------------------------------------------------------------
  // LS0 and LS1 requests on a common bank word, one of them a store, are one
  // request, which reports its halves as LS0's. Otherwise each request has
  // its own first half, and the one granted first gives TRAP_TVAL, so both
  // are offered.
  function void data_errors(cas_commit rec, ls_t ls[2], bit ie_at_commit);
    bit merged = 0;
    if (ls[0].active && ls[1].active && !ls[0].qpp && !ls[1].qpp &&
        (ls[0].store || ls[1].store)) begin
      logic [31:0] bytes[2][$];
      bit words[logic [31:0]];
      access_bytes(ls[0], bytes[0]);
      access_bytes(ls[1], bytes[1]);
      foreach (bytes[0][index]) words[bytes[0][index] >> 3] = 1;
      foreach (bytes[1][index]) if (words.exists(bytes[1][index] >> 3)) merged = 1;
    end
    // Kinds of the failing accesses, for the run's summary: a scalar load, a
    // VLD, a VLDQ, a partial store, a VSTQ, a merged request
    rec.error_kinds = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (ecc_bad[slot].size() == 0) continue;
      if (ls[slot].qpp) rec.error_kinds[ls[slot].store ? 4 : 2] = 1'b1;
      else if (ls[slot].store) rec.error_kinds[3] = 1'b1;
      else rec.error_kinds[ls[slot].vector ? 1 : 0] = 1'b1;
    end
    if (merged && rec.error_kinds != 0) rec.error_kinds[5] = 1'b1;
    if (merged) begin
      foreach (ecc_bad[1][index]) ecc_bad[0].push_back(ecc_bad[1][index]);
      ecc_bad[1].delete();
    end
    rec.error_tvals.delete();
    for (int slot = 0; slot < 2; slot++) begin
      if (ecc_bad[slot].size() > 0) rec.error_tvals.push_back(first_half(ecc_bad[slot]));
    end
    rec.data_error = (rec.error_tvals.size() > 0);
    rec.error_ie   = ie_at_commit;
  endfunction

  // Entry in place of the bundle at pc, or of the next bundle after a WFI,
  // or the stop in the fault state. TVAL is the first of the values offered,
  // and a TRAP_TVAL read accepts the others until the next trap.
  function cas_commit data_error(logic [31:0] tvals[$], bit stop);
    cas_commit rec = new();
    rec.pc        = pc;
    rec.commit    = 0;
    rec.trap      = 1;
    rec.cause     = cas_pkg::CAUSE_DATA_ERROR;
    rec.tval      = tvals[0];
    rec.tail_mask = tail_mask(pc);
    rec.in_loop   = (rec.tail_mask != 8'hFF);
    rec.loop_end  = ends_loop(pc);
    qpp_replaced  = holds_qpp(pc);
    bundles++;
    waiting = 0;
    if (stop) begin
      rec.double_fault = 1;
      stopped          = 1;
      fault_addr       = pc;
      fault_synd       = {1'b1, 18'd0, cause_reg[4:0], 3'd0, 5'(cas_pkg::CAUSE_DATA_ERROR)};
      rec.next_pc      = pc;
      return rec;
    end
    epc       = pc;
    cause_reg = {27'd0, 5'(cas_pkg::CAUSE_DATA_ERROR)};
    tval      = tvals[0];
    tval_alts.delete();
    foreach (tvals[index]) if (index > 0) tval_alts.push_back(tvals[index]);
    ppriv       = priv;
    pie         = ie;
    pdomain     = domain;
    ie          = 0;
    priv        = 1;
    pc          = tvec;
    rec.next_pc = tvec;
    return rec;
  endfunction

  // --------------------------------------------------------------------------
  // Load-store address and checks
  // --------------------------------------------------------------------------
  function void address_check(ref ls_t a, input logic [7:0] tmask);
    dec_t d = a.d;
    string name = d.entry.name;
    logic [31:0] base = r[d.rs1];
    logic [31:0] increment;
    logic [5:0] opcode = d.entry.op;
    int ri = int'(d.mode_bits[6:2]);
    a.qpp = 0;
    if (d.qpp) begin
      qpp_check(a, tmask);
      return;
    end
    a.store  = opcode[3];
    a.vector = (name == "VLD" || name == "VST");
    case (opcode[2:0])
      3'd0, 3'd1: a.size = 1;
      3'd2, 3'd3: a.size = 2;
      3'd4:       a.size = 4;
      3'd5:       a.size = 8;
      default:    a.size = 16;
    endcase
    if (a.store) begin
      case (opcode[2:0])
        3'd0: a.size = 1;
        3'd1: a.size = 2;
        3'd2: a.size = 4;
        3'd3: a.size = 8;
        default: a.size = 16;
      endcase
    end
    a.addr = base;
    a.mask = a.vector ? (pred_value(int'(d.pred)) & tmask) : 8'hFF;

    // Post-increment
    case (d.amode)
      0: a.new_base = base + 32'(longint'($signed(d.mode_bits)) * a.size);
      1: a.new_base = base + r[ri];
      2: begin
        logic [31:0] desc = r[(d.rs1+1)%32];
        logic [31:0] length = {16'd0, desc[31:16]};
        logic [31:0] buffer = {base[31:16], desc[15:0]};
        logic [31:0] next;
        increment = d.mode_bits[1] ? 32'(longint'($signed(d.mode_bits[6:2])) * a.size) : r[ri];
        next = base + increment;
        if (next >= buffer + length) a.new_base = next - length;
        else if (next < buffer) a.new_base = next + length;
        else a.new_base = next;
      end
      default: begin
        logic [15:0] low = rev16(rev16(base[15:0]) + rev16(r[ri][15:0]));
        a.new_base = {base[31:16], low};
      end
    endcase

    // Span of enabled bytes
    a.accesses = 1;
    a.first    = a.addr;
    a.last     = a.addr + 32'(a.size - 1);
    a.control  = 0;
    a.fault    = cas_pkg::CAUSE_NONE;
    if (a.vector) begin
      int low_lane = -1;
      int high_lane = -1;
      for (int lane_index = 0; lane_index < 8; lane_index++) begin
        if (a.mask[lane_index]) begin
          if (low_lane < 0) low_lane = lane_index;
          high_lane = lane_index;
        end
      end
      if (low_lane < 0) begin
        a.accesses = 0;
        return;
      end
      a.first = a.addr + 32'(2 * low_lane);
      a.last  = a.addr + 32'(2 * high_lane + 1);
    end

    // 1 alignment
    if ((a.addr & 32'((a.vector ? 2 : a.size) - 1)) != 0) begin
      a.fault = cas_pkg::CAUSE_MISALIGNED;
      return;
    end

    // 2 target
    if (a.first < dtcm_size && a.last < dtcm_size && a.last >= a.first) begin
      // 3 MPU at the first and last enabled byte
      if (!mpu_byte_ok(
              a.first, a.store ? 1 : 0, priv, domain
          ) || !mpu_byte_ok(
              a.last, a.store ? 1 : 0, priv, domain
          ))
        a.fault = a.store ? cas_pkg::CAUSE_STORE_FAULT : cas_pkg::CAUSE_LOAD_FAULT;
      return;
    end
    if (a.size == 4 && !a.vector && a.addr >= cas_pkg::CTRL_BASE &&
        a.addr < cas_pkg::CTRL_BASE + cas_pkg::CTRL_SIZE) begin
      logic [31:0] rdata;
      bit any_value;
      a.control = 1;
      // 4 control page
      if (!priv && a.addr[15:12] != cas_pkg::PAGE_LOOP) begin
        a.fault = cas_pkg::CAUSE_PRIVILEGED;
        return;
      end
      if (!ctrl_access(a.addr[15:0], a.store, r[d.rd], rdata, 0, any_value))
        a.fault = cas_pkg::CAUSE_MMIO_FAULT;
      return;
    end
    a.fault = a.store ? cas_pkg::CAUSE_STORE_FAULT : cas_pkg::CAUSE_LOAD_FAULT;
  endfunction

  // --------------------------------------------------------------------------
  // QPP engines
  // --------------------------------------------------------------------------
  // Setups and readbacks make no access and cannot fault. A gather or
  // scatter with no enabled lane makes no request and skips every check.
  function void qpp_check(ref ls_t a, input logic [7:0] tmask);
    dec_t d = a.d;
    int engine = d.engine;
    logic [31:0] base = qpp_base[engine];
    logic [32:0] last;
    bit residue_used[8];
    a.qpp       = 1;
    a.qpp_check = 0;
    a.control   = 0;
    a.vector    = 1;
    a.size      = 2;
    a.accesses  = 0;
    a.fault     = cas_pkg::CAUSE_NONE;
    a.store     = (d.entry.name == "VSTQ");
    a.addr      = base;
    a.mask      = 8'hFF;
    a.new_base  = '0;
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      a.lane_addr[lane_index] = base + {16'd0, qpp_p[engine][lane_index], 3'd0};
      residue_used[lane_index] = 0;
    end
    if (!(d.entry.name inside {"VLDQ", "VSTQ"})) return;
    a.mask = pred_value(int'(d.pred)) & tmask;
    if (a.mask == 0) return;
    a.accesses = 1;

    // 1 alignment
    if (base[0]) begin
      a.fault     = cas_pkg::CAUSE_MISALIGNED;
      a.qpp_check = 1;
      return;
    end

    // 2 lane state, lowest offending enabled lane
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      logic [12:0] index = qpp_p[engine][lane_index];
      if (!a.mask[lane_index]) continue;
      if (index >= qpp_k[engine] || residue_used[index[2:0]]) begin
        a.fault     = cas_pkg::CAUSE_QPP_FAULT;
        a.qpp_check = (index >= qpp_k[engine]) ? 2 : 3;
        a.addr      = a.lane_addr[lane_index];
        return;
      end
      residue_used[index[2:0]] = 1;
    end

    // 3 window inside the DTCM, without wrap
    last = {1'b0, base} + {17'd0, qpp_k[engine], 3'd0} - 33'd7;
    if (last >= {1'b0, dtcm_size}) begin
      a.fault     = a.store ? cas_pkg::CAUSE_STORE_FAULT : cas_pkg::CAUSE_LOAD_FAULT;
      a.qpp_check = 4;
      return;
    end

    // 4 one MPU region for the whole window
    if (!mpu_window_ok(base, last[31:0], a.store ? 1 : 0, priv, domain)) begin
      a.fault     = a.store ? cas_pkg::CAUSE_STORE_FAULT : cas_pkg::CAUSE_LOAD_FAULT;
      a.qpp_check = 5;
    end
  endfunction

  // P advances first, with the old H
  function void qpp_advance(int engine);
    logic [12:0] k = qpp_k[engine];
    for (int lane_index = 0; lane_index < 8; lane_index++) begin
      logic [13:0] index_sum = {1'b0, qpp_p[engine][lane_index]} +
          {1'b0, qpp_h[engine][lane_index]};
      logic [13:0] step_sum = {1'b0, qpp_h[engine][lane_index]} + {1'b0, qpp_e[engine]};
      qpp_p[engine][lane_index] = 13'((index_sum >= {1'b0, k}) ? index_sum - {1'b0, k} : index_sum);
      qpp_h[engine][lane_index] = 13'((step_sum >= {1'b0, k}) ? step_sum - {1'b0, k} : step_sum);
    end
  endfunction

  // Runs at commit. The bundle rules leave at most one syllable an engine and
  // one access a bundle, so the engine and the memory change here directly.
  function void exec_qpp(ls_t a, cas_commit rec, ref reg_write_t sw_list[$],
                         ref reg_write_t vw_list[$], input int slot);
    dec_t d = a.d;
    int engine = d.engine;
    reg_write_t write;
    write.any_value = 0;
    write.addr      = d.rd;
    case (d.entry.name)
      "VLDQ", "VSTQ": begin
        logic [127:0] value = v[d.vd];
        bit varies = 0;
        for (int lane_index = 1; lane_index < 8; lane_index++) begin
          if (qpp_h[engine][lane_index] != qpp_h[engine][0]) varies = 1;
        end
        rec.qpp_e_nonzero = (qpp_e[engine] != 0);
        rec.qpp_h_varies  = varies;
        rec.qpp_no_lane   = !a.accesses;
        if (!a.store) begin
          logic [31:0] bytes[$];
          access_bytes(a, bytes);
          ecc_read_bytes(bytes, slot);
        end
        for (int lane_index = 0; lane_index < 8; lane_index++) begin
          logic [31:0] addr = a.lane_addr[lane_index];
          if (!a.accesses || !a.mask[lane_index]) continue;
          if (a.store) begin
            gather8(addr, v[d.vd][16*lane_index+:8], slot);
            gather8(addr + 32'd1, v[d.vd][16*lane_index+8+:8], slot);
          end else begin
            value[16*lane_index+:16] = read16(addr);
          end
        end
        flush_writes();
        if (!a.store) begin
          write.data = value;
          vw_list.push_back(write);
        end
        qpp_advance(engine);
      end
      "QSETB": begin
        logic [31:0] descriptor = r[d.rs2];
        qpp_base[engine] = r[d.rs1];
        qpp_k[engine]    = descriptor[12:0];
        qpp_e[engine]    = descriptor[28:16];
      end
      "QSETP", "QSETH": begin
        for (int lane_index = 0; lane_index < 8; lane_index++) begin
          logic [12:0] field = v[d.vd][16*lane_index+:13];
          if (d.entry.name == "QSETP") qpp_p[engine][lane_index] = field;
          else qpp_h[engine][lane_index] = field;
        end
      end
      "QGETB": begin
        write.data = {96'd0, qpp_base[engine]};
        sw_list.push_back(write);
        write.addr = (d.rd + 1) % 32;
        write.data = {96'd0, 3'd0, qpp_e[engine], 3'd0, qpp_k[engine]};
        sw_list.push_back(write);
      end
      default: begin
        logic [127:0] value = '0;
        for (int lane_index = 0; lane_index < 8; lane_index++) begin
          value[16*lane_index+:16] = {3'd0, (d.entry.name == "QGETP") ?
                                      qpp_p[engine][lane_index] : qpp_h[engine][lane_index]};
        end
        write.data = value;
        vw_list.push_back(write);
      end
    endcase
  endfunction

  // Debug view of the engines: INDEX[4] selects the engine, INDEX[3:0] the word
  function logic [31:0] qpp_debug_read(int index);
    int engine = (index >> 4) & 1;
    int word = index & 15;
    case (word)
      0: return qpp_base[engine];
      1: return {3'd0, qpp_e[engine], 3'd0, qpp_k[engine]};
      2, 3, 4, 5: return {3'd0, qpp_p[engine][2*(word-2)+1], 3'd0, qpp_p[engine][2*(word-2)]};
      6, 7, 8, 9: return {3'd0, qpp_h[engine][2*(word-6)+1], 3'd0, qpp_h[engine][2*(word-6)]};
      default: return '0;
    endcase
  endfunction

  function void qpp_debug_write(int index, logic [31:0] data);
    int engine = (index >> 4) & 1;
    int word = index & 15;
    case (word)
      0: qpp_base[engine] = data;
      1: begin
        qpp_k[engine] = data[12:0];
        qpp_e[engine] = data[28:16];
      end
      2, 3, 4, 5: begin
        qpp_p[engine][2*(word-2)]   = data[12:0];
        qpp_p[engine][2*(word-2)+1] = data[28:16];
      end
      6, 7, 8, 9: begin
        qpp_h[engine][2*(word-6)]   = data[12:0];
        qpp_h[engine][2*(word-6)+1] = data[28:16];
      end
      default: ;
    endcase
  endfunction

  function void exec_load(ls_t a, cas_commit rec, ref reg_write_t sw_list[$],
                          ref reg_write_t vw_list[$], input int slot);
    dec_t d = a.d;
    reg_write_t write;
    write.any_value = 0;
    write.addr      = d.rs1;
    write.data      = {96'd0, a.new_base};
    sw_list.push_back(write);
    if (a.store) return;
    if (!a.control) begin
      logic [31:0] bytes[$];
      access_bytes(a, bytes);
      ecc_read_bytes(bytes, slot);
    end
    if (a.vector) begin
      logic [127:0] value = v[d.rd];
      if (a.accesses) begin
        for (int lane_index = 0; lane_index < 8; lane_index++) begin
          if (a.mask[lane_index]) value[16*lane_index+:16] = read16(a.addr + 32'(2 * lane_index));
        end
      end
      write.addr = d.rd;
      write.data = value;
      vw_list.push_back(write);
      return;
    end
    if (a.control) begin
      logic [31:0] rdata;
      bit any_value;
      void'(ctrl_access(a.addr[15:0], 0, '0, rdata, 0, any_value));
      write.addr      = d.rd;
      write.data      = {96'd0, rdata};
      write.any_value = any_value;
      if (a.addr[15:0] == {cas_pkg::PAGE_TRAP, cas_pkg::TRAP_TVAL}) begin
        foreach (tval_alts[index]) begin
          if (write.alts < 4) begin
            write.alt[write.alts] = tval_alts[index];
            write.alts++;
          end
        end
      end
      sw_list.push_back(write);
      return;
    end
    begin
      logic [63:0] raw = '0;
      logic [31:0] value;
      for (int index = 0; index < a.size; index++) raw[8*index+:8] = read8(a.addr + 32'(index));
      case (d.entry.name)
        "LB": value = {{24{raw[7]}}, raw[7:0]};
        "LBU": value = {24'd0, raw[7:0]};
        "LH": value = {{16{raw[15]}}, raw[15:0]};
        "LHU": value = {16'd0, raw[15:0]};
        default: value = raw[31:0];
      endcase
      write.addr = d.rd;
      write.data = {96'd0, value};
      sw_list.push_back(write);
      if (d.entry.name == "LD") begin
        write.addr = d.rd + 1;
        write.data = {96'd0, raw[63:32]};
        sw_list.push_back(write);
      end
    end
  endfunction

  function logic [7:0] read8(logic [31:0] addr);
    if (!dtcm_known[addr]) begin
      warnings.push_back($sformatf("load of unwritten DTCM byte %08h at pc %08h", addr, pc));
    end
    return dtcm[addr];
  endfunction

  function logic [15:0] read16(logic [31:0] addr);
    return {read8(addr + 1), read8(addr)};
  endfunction

  function void write8(logic [31:0] addr, logic [7:0] data);
    dtcm[addr]         = data;
    dtcm_known[addr]   = 1;
    dtcm_touched[addr] = 1;
    ecc_encode_half(addr);
  endfunction

  function void exec_store(ls_t a, int slot);
    dec_t d = a.d;
    if (a.vector) begin
      for (int lane_index = 0; lane_index < 8; lane_index++) begin
        if (a.mask[lane_index]) begin
          gather8(a.addr + 32'(2 * lane_index), v[d.rd][16*lane_index+:8], slot);
          gather8(a.addr + 32'(2 * lane_index + 1), v[d.rd][16*lane_index+8+:8], slot);
        end
      end
      return;
    end
    begin
      logic [63:0] data = {r[(d.rd+1)%32], r[d.rd]};
      for (int index = 0; index < a.size; index++) begin
        gather8(a.addr + 32'(index), data[8*index+:8], slot);
      end
    end
  endfunction

  // The bytes a DTCM access enables
  function void access_bytes(ls_t a, output logic [31:0] bytes[$]);
    bytes.delete();
    if (!a.accesses || a.control) return;
    if (a.qpp) begin
      for (int lane_index = 0; lane_index < 8; lane_index++) begin
        if (a.mask[lane_index]) begin
          bytes.push_back(a.lane_addr[lane_index]);
          bytes.push_back(a.lane_addr[lane_index] + 32'd1);
        end
      end
    end else if (a.vector) begin
      for (int lane_index = 0; lane_index < 8; lane_index++) begin
        if (a.mask[lane_index]) begin
          bytes.push_back(a.addr + 32'(2 * lane_index));
          bytes.push_back(a.addr + 32'(2 * lane_index + 1));
        end
      end
    end else begin
      for (int index = 0; index < a.size; index++) bytes.push_back(a.addr + 32'(index));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Scalar slot
  // --------------------------------------------------------------------------
  function void exec_scalar(
      dec_t d, cas_commit rec, logic [31:0] fallthrough, ref reg_write_t sw_list[$],
      ref reg_write_t pw_list[$], ref logic [4:0] flags, ref bit csrw, ref logic [4:0] csrw_value,
      ref bit taken, ref logic [31:0] target, ref bit rett, ref bit trap_syl,
      ref logic [11:0] trap_value, ref bit setup, ref int setup_loop, ref bit setup_elem,
      ref logic [31:0] setup_count, ref logic [31:0] setup_end);
    logic [31:0] a = r[d.rs1];
    logic [31:0] b = r[d.rs2];
    logic [31:0] imm = {{20{d.imm12[11]}}, d.imm12};
    logic [31:0] result;
    bit write = 1;
    bit flag = 0;
    reg_write_t entry;
    string name = d.entry.name;
    logic [31:0] branch_target = pc + 32'(longint'($signed(d.word[11:0])) * 4);
    entry.any_value = 0;
    case (name)
      "NOP":   write = 0;
      "ADD":   result = a + b;
      "SUB":   result = a - b;
      "AND":   result = a & b;
      "OR":    result = a | b;
      "XOR":   result = a ^ b;
      "SLL":   result = a << b[4:0];
      "SRL":   result = a >> b[4:0];
      "SRA":   result = $signed(a) >>> b[4:0];
      "SLT":   result = {31'd0, $signed(a) < $signed(b)};
      "SLTU":  result = {31'd0, a < b};
      "MIN":   result = ($signed(a) < $signed(b)) ? a : b;
      "MAX":   result = ($signed(a) > $signed(b)) ? a : b;
      "ADDS":  result = 32'(sat(longint'($signed(a)) + longint'($signed(b)), 32, flag));
      "SUBS":  result = 32'(sat(longint'($signed(a)) - longint'($signed(b)), 32, flag));
      "ADDH2S": begin
        result[15:0] = 16'(sat(longint'($signed(a[15:0])) + longint'($signed(b[15:0])), 16, flag));
        result[31:16] =
            16'(sat(longint'($signed(a[31:16])) + longint'($signed(b[31:16])), 16, flag));
      end
      "ADDPK": begin
        result[15:0]  = 16'(sat(longint'($signed(a[15:0])) + longint'($signed(b[15:0])), 16, flag));
        result[31:16] = a[31:16];
      end
      "MUL":   result = a * b;
      "MULH": begin
        longint product = longint'($signed(a)) * longint'($signed(b));
        result = product[63:32];
      end
      "MULHU": begin
        logic [63:0] product = {32'd0, a} * {32'd0, b};
        result = product[63:32];
      end
      "ADDM": begin
        logic [31:0] t = a + {16'd0, b[15:0]};
        result = (t >= {16'd0, b[31:16]}) ? t - {16'd0, b[31:16]} : t;
      end
      "ADDI":  result = a + imm;
      "ANDI":  result = a & imm;
      "ORI":   result = a | imm;
      "XORI":  result = a ^ imm;
      "SLLI":  result = a << d.imm12[4:0];
      "SRLI":  result = a >> d.imm12[4:0];
      "SRAI":  result = $signed(a) >>> d.imm12[4:0];
      "SLTI":  result = {31'd0, $signed(a) < $signed(imm)};
      "MOVI":  result = {{15{d.word[16]}}, d.word[16:0]};
      "MOVHI": result = {d.word[15:0], r[d.rd][15:0]};
      "J", "CALL": begin
        taken  = 1;
        target = pc + 32'(longint'($signed(d.word[21:0])) * 4);
        write  = (name == "CALL");
        d.rd   = 31;
        result = fallthrough;
      end
      "JR", "CALLR": begin
        taken  = 1;
        target = a & ~32'd3;
        write  = (name == "CALLR");
        d.rd   = 31;
        result = fallthrough;
      end
      "RETT": begin
        rett  = 1;
        write = 0;
      end
      "WFI": begin
        wfi_seen = 1;
        write    = 0;
      end
      "TRAP": begin
        trap_syl   = 1;
        trap_value = d.imm12;
        write      = 0;
      end
      "LOOPI", "LOOPR": begin
        setup       = 1;
        setup_loop  = int'(d.word[21]);
        setup_elem  = d.word[20];
        setup_count = (name == "LOOPI") ? {22'd0, d.word[19:10]} : a;
        setup_end   = pc + 32'(4 * int'(d.word[9:0]));
        write       = 0;
      end
      "CSRR": begin
        if (d.word[11:0] == cas_pkg::CSR_STICKY) begin
          result = {27'd0, sticky};
        end else begin
          result = '0;
          entry.any_value = 1;
        end
      end
      "CSRW": begin
        csrw       = 1;
        csrw_value = a[4:0];
        write      = 0;
      end
      "PAND", "POR", "PXOR", "PANDN", "PMOV": begin
        logic [7:0] pa = pred_value(int'(d.word[14:12]));
        logic [7:0] pb = pred_value(int'(d.word[9:7]));
        reg_write_t pwrite;
        pwrite.any_value = 0;
        pwrite.addr = int'(d.word[19:17]);
        case (name)
          "PAND":  pwrite.data = {120'd0, pa & pb};
          "POR":   pwrite.data = {120'd0, pa | pb};
          "PXOR":  pwrite.data = {120'd0, pa ^ pb};
          "PANDN": pwrite.data = {120'd0, pa & ~pb};
          default: pwrite.data = {120'd0, a[7:0]};
        endcase
        pw_list.push_back(pwrite);
        write = 0;
      end
      "PGET":  result = {24'd0, pred_value(int'(d.word[14:12]))};
      default: begin
        // Conditional branches
        logic [5:0] base_op = d.entry.op & 6'h2F;
        write = 0;
        b = r[int'(d.word[16:12])];
        a = r[int'(d.word[21:17])];
        case (base_op)
          6'h28:   taken = (a == b);
          6'h29:   taken = (a != b);
          6'h2A:   taken = ($signed(a) < $signed(b));
          6'h2B:   taken = ($signed(a) >= $signed(b));
          6'h2C:   taken = (a < b);
          default: taken = (a >= b);
        endcase
        target = branch_target;
      end
    endcase
    if (flag) flags[cas_pkg::STK_SCALAR] = 1;
    if (write) begin
      entry.addr = d.rd;
      entry.data = {96'd0, result};
      sw_list.push_back(entry);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Viterbi code of rate 1/3, constraint length 7
  // --------------------------------------------------------------------------
  // Generators in octal. Bit 6 taps the current input and bit 6 - m the
  // input m steps back, which is bit m - 1 of the state.
  static function logic [6:0] viterbi_generator(int n);
    case (n)
      0:       return 7'o133;
      1:       return 7'o171;
      default: return 7'o165;
    endcase
  endfunction

  static function int viterbi_code_bit(int state, int u, int n);
    logic [6:0] register_bits;
    register_bits[6] = 1'(u);
    for (int m = 1; m <= 6; m++) register_bits[6-m] = state[m-1];
    return int'(^(register_bits & viterbi_generator(n)));
  endfunction

  // State mask of one generator as the taps on the state bits alone
  static function int viterbi_state_mask(int n);
    int mask = 0;
    for (int position = 0; position < 6; position++) begin
      if (viterbi_code_bit(1 << position, 0, n) != viterbi_code_bit(0, 0, n)) mask |= 1 << position;
    end
    return mask;
  endfunction

  static function int viterbi_branch_metric(int state, int u, logic [31:0] soft_bits);
    int metric = 0;
    for (int n = 0; n < 3; n++) begin
      int soft_bit = int'($signed(soft_bits[8*n+:8]));
      metric += viterbi_code_bit(state, u, n) ? soft_bit : -soft_bit;
    end
    return metric;
  endfunction

  function void vvacs(dec_t d, ref reg_write_t sw_list[$], ref reg_write_t vw_list[$]);
    int group = int'(d.pred[1:0]);
    logic [127:0] lower_bank = v[d.va];
    logic [127:0] upper_bank = v[int'(d.va)+4];
    logic [31:0] soft_bits = r[d.vb];
    logic [255:0] metrics = '0;
    logic [15:0] decisions = '0;
    reg_write_t entry;
    entry.any_value = 0;
    for (int t = 0; t < 16; t++) begin
      int i = t >> 1;
      int u = t & 1;
      int j = 8 * group + i;
      int lower_metric = viterbi_branch_metric(j, u, soft_bits);
      int upper_metric = viterbi_branch_metric(j + 32, u, soft_bits);
      logic [15:0] lower = lower_bank[16*i+:16] + 16'(lower_metric);
      logic [15:0] upper = upper_bank[16*i+:16] + 16'(upper_metric);
      logic [15:0] difference = upper - lower;
      decisions[t] = ($signed(difference) > 0);
      metrics[16*t+:16] = decisions[t] ? upper : lower;

      // Candidates and compares that pass a wrap
      if (int'($signed(lower)) != int'($signed(lower_bank[16*i+:16])) + lower_metric ||
          int'($signed(upper)) != int'($signed(upper_bank[16*i+:16])) + upper_metric)
        vvacs_facts.vvacs_wrap15 = 1;
      if (int'(lower) != int'(lower_bank[16*i+:16]) + lower_metric ||
          int'(upper) != int'(upper_bank[16*i+:16]) + upper_metric)
        vvacs_facts.vvacs_wrap16 = 1;
      if (int'($signed(upper)) - int'($signed(lower)) != int'($signed(difference)))
        vvacs_facts.vvacs_compare_wrap = 1;
    end
    vvacs_facts.vvacs           = 1;
    vvacs_facts.vvacs_decisions = decisions;
    entry.addr = d.vd;
    entry.data = metrics[127:0];
    vw_list.push_back(entry);
    entry.addr = (d.vd + 1) % 32;
    entry.data = metrics[255:128];
    vw_list.push_back(entry);
    entry.addr = 16 + int'(d.f4);
    entry.data = {112'd0, decisions};
    sw_list.push_back(entry);
  endfunction

  // --------------------------------------------------------------------------
  // Radix-4 FFT butterfly
  // --------------------------------------------------------------------------
  // Clamps are recorded for all four outputs, so that cover points can tell
  // a clamp of the unwritten half or of a disabled lane from a flagged one.
  function void vfft4(dec_t d, logic [7:0] mask, ref reg_write_t vw_list[$],
                      ref logic [4:0] flags);
    int half = int'(d.f4[3]);
    bit inverse = d.f4[2];
    int shift = int'(d.f4[1:0]);
    logic [127:0] x[4];
    logic [127:0] written[2];
    reg_write_t entry;
    x[0] = v[d.va];
    x[1] = v[(d.va+1)%32];
    x[2] = v[d.vb];
    x[3] = v[(d.vb+1)%32];
    written[0] = v[d.vd];
    written[1] = v[(d.vd+1)%32];
    vvacs_facts.fft                = 1;
    vvacs_facts.fft_form           = d.f4;
    vvacs_facts.fft_mask           = mask;
    vvacs_facts.fft_clamp          = '0;
    vvacs_facts.fft_clamp_disabled = '0;

    for (int k = 0; k < 4; k++) begin
      longint xr[4];
      longint xi[4];
      longint yr[4];
      longint yi[4];
      longint a0r, a0i, a1r, a1i, b0r, b0i, b1r, b1i, rr, ri;
      foreach (x[n]) begin
        xr[n] = lane(x[n], 2 * k);
        xi[n] = lane(x[n], 2 * k + 1);
      end
      a0r = xr[0] + xr[2];
      a0i = xi[0] + xi[2];
      a1r = xr[0] - xr[2];
      a1i = xi[0] - xi[2];
      b0r = xr[1] + xr[3];
      b0i = xi[1] + xi[3];
      b1r = xr[1] - xr[3];
      b1i = xi[1] - xi[3];

      // Forward multiplies b1 by -j, inverse by +j
      rr = inverse ? -b1i : b1i;
      ri = inverse ? b1r : -b1r;

      yr[0] = a0r + b0r;
      yi[0] = a0i + b0i;
      yr[1] = a1r + rr;
      yi[1] = a1i + ri;
      yr[2] = a0r - b0r;
      yi[2] = a0i - b0i;
      yr[3] = a1r - rr;
      yi[3] = a1i - ri;

      for (int output_index = 0; output_index < 4; output_index++) begin
        for (int part = 0; part < 2; part++) begin
          int lane_index = 2 * k + part;
          bit clamp = 0;
          longint z = sat(rnd(part ? yi[output_index] : yr[output_index], shift), 16, clamp);
          if (clamp && mask[lane_index]) vvacs_facts.fft_clamp[2*output_index+part] = 1;
          if (clamp && !mask[lane_index])
            vvacs_facts.fft_clamp_disabled[2*output_index+part] = 1;
          if (output_index / 2 != half || !mask[lane_index]) continue;
          written[output_index%2][16*lane_index+:16] = 16'(z);
          if (clamp) flags[cas_pkg::STK_VALU] = 1;
        end
      end
    end

    entry.any_value = 0;
    entry.addr      = d.vd;
    entry.data      = written[0];
    vw_list.push_back(entry);
    entry.addr = (d.vd + 1) % 32;
    entry.data = written[1];
    vw_list.push_back(entry);
  endfunction

  // --------------------------------------------------------------------------
  // Vector slots
  // --------------------------------------------------------------------------
  function void exec_vector(dec_t d, logic [7:0] tmask, ref reg_write_t sw_list[$],
                            ref reg_write_t vw_list[$], ref reg_write_t pw_list[$],
                            ref logic [4:0] flags);
    string name = d.entry.name;
    logic [127:0] va = v[d.va];
    logic [127:0] vb = v[d.vb];
    logic [127:0] old = v[d.vd];
    logic [127:0] result = old;
    logic [7:0] pred = pred_value(int'(d.pred));
    logic [7:0] mask = pred & tmask;
    int shift = int'(d.f4);
    bit valu_flag = 0;
    bit mac_flag = 0;
    bit pack_flag = 0;
    bit turbo_flag = 0;
    reg_write_t entry;
    entry.any_value = 0;
    entry.addr = d.vd;

    // Lane to scalar in V0, as in V1
    if (name == "VEXTR" && d.entry.cls == 3'd2) begin
      int sel = int'(d.f4[2:0]);
      vvacs_facts.vextr_v0 = 1;
      if (mask[sel]) begin
        entry.data = {96'd0, 32'(lane(va, sel))};
        sw_list.push_back(entry);
      end
      return;
    end

    // Lane-wise ALU
    if (d.entry.op <= 6'h15 && !(name inside {"VCMPEQ", "VCMPLT", "VCMPLE"})) begin
      for (int i = 0; i < 8; i++) begin
        longint x = lane(va, i);
        longint y = lane(vb, i);
        longint z;
        bit lane_flag = 0;
        bit enabled = mask[i];
        case (name)
          "VADD": z = x + y;
          "VSUB": z = x - y;
          "VADDS": z = sat(x + y, 16, lane_flag);
          "VSUBS": z = sat(x - y, 16, lane_flag);
          "VMIN": z = (x < y) ? x : y;
          "VMAX": z = (x > y) ? x : y;
          "VABS": z = sat((x < 0) ? -x : x, 16, lane_flag);
          "VNEG": z = sat(-x, 16, lane_flag);
          "VAND": z = longint'(va[16*i+:16] & vb[16*i+:16]);
          "VOR": z = longint'(va[16*i+:16] | vb[16*i+:16]);
          "VXOR": z = longint'(va[16*i+:16] ^ vb[16*i+:16]);
          "VSHL": z = longint'(va[16*i+:16] << shift);
          "VSRA": z = x >>> shift;
          "VSRL": z = longint'(va[16*i+:16] >> shift);
          "VSHLS": z = sat(x * (longint'(1) <<< shift), 16, lane_flag);
          "VSEL": begin
            z = pred[i] ? x : y;
            enabled = tmask[i];
          end
          "VBCAST": z = longint'(r[d.va][15:0]);
          "VMOVI": z = longint'($signed({d.va, d.vb}));
          default: z = x;
        endcase
        if (enabled) begin
          result[16*i+:16] = 16'(z);
          if (lane_flag) valu_flag = 1;
        end
      end
      if (valu_flag) flags[cas_pkg::STK_VALU] = 1;
      entry.data = result;
      vw_list.push_back(entry);
      return;
    end

    // Compares and reductions
    if (name inside {"VCMPEQ", "VCMPLT", "VCMPLE"}) begin
      logic [7:0] bits = '0;
      for (int i = 0; i < 8; i++) begin
        longint x = lane(va, i);
        longint y = lane(vb, i);
        case (name)
          "VCMPEQ": bits[i] = mask[i] && (x == y);
          "VCMPLT": bits[i] = mask[i] && (x < y);
          default:  bits[i] = mask[i] && (x <= y);
        endcase
      end
      entry.addr = int'(d.vd[2:0]);
      entry.data = {120'd0, bits};
      pw_list.push_back(entry);
      return;
    end
    if (name inside {"VRADD", "VRMAX", "VRMAXI"}) begin
      longint sum = 0;
      longint best = -32768;
      int best_index = -1;
      for (int i = 0; i < 8; i++) begin
        if (mask[i]) begin
          sum += lane(va, i);
          if (best_index < 0 || lane(va, i) > best) begin
            best = lane(va, i);
            best_index = i;
          end
        end
      end
      case (name)
        "VRADD": entry.data = {96'd0, 32'(sum)};
        "VRMAX": entry.data = {96'd0, 32'(best)};
        default: entry.data = {96'd0, 32'((best_index < 0) ? 0 : best_index)};
      endcase
      sw_list.push_back(entry);
      return;
    end

    // V0 multiply-accumulate
    if (d.entry.cls == 3'd2 && d.entry.op >= 6'h20 && d.entry.op <= 6'h29) begin
      logic [127:0] pair_low = v[d.vd];
      logic [127:0] pair_high = v[(d.vd+1)%32];
      logic [255:0] acc = {pair_high, pair_low};
      logic [255:0] acc_new = acc;
      for (int i = 0; i < 8; i++) begin
        int k = i / 2;
        longint ar = lane(va, 2 * k);
        longint ai = lane(va, 2 * k + 1);
        longint br = lane(vb, 2 * k);
        longint bi = lane(vb, 2 * k + 1);
        longint a_old = longint'($signed(acc[32*i+:32]));
        longint term;
        longint z;
        bit lane_flag = 0;
        bit real_part = (i % 2 == 0);
        case (name)
          "VMUL": z = lane(va, i) * lane(vb, i);
          "VMAC": z = sat(a_old + lane(va, i) * lane(vb, i), 32, lane_flag);
          "VMSU": z = sat(a_old - lane(va, i) * lane(vb, i), 32, lane_flag);
          "VCMUL": z = sat(real_part ? ar * br - ai * bi : ar * bi + ai * br, 32, lane_flag);
          "VCMAC":
          z = sat(a_old + (real_part ? ar * br - ai * bi : ar * bi + ai * br), 32, lane_flag);
          "VCMULJ": z = sat(real_part ? ar * br + ai * bi : ai * br - ar * bi, 32, lane_flag);
          "VCMACJ":
          z = sat(a_old + (real_part ? ar * br + ai * bi : ai * br - ar * bi), 32, lane_flag);
          "VRND": begin
            logic [255:0] source = {v[(d.va+1)%32], v[d.va]};
            z = sat(rnd(longint'($signed(source[32*i+:32])), shift), 16, lane_flag);
          end
          "VMULR": z = sat(rnd(lane(va, i) * lane(vb, i), shift), 16, lane_flag);
          default: begin
            term = real_part ? ar * br - ai * bi : ar * bi + ai * br;
            z = sat(rnd(term, shift), 16, lane_flag);
          end
        endcase
        if (mask[i]) begin
          if (name inside {"VRND", "VMULR", "VCMULR"}) result[16*i+:16] = 16'(z);
          else acc_new[32*i+:32] = 32'(z);
          if (lane_flag) mac_flag = 1;
        end
      end
      if (mac_flag) flags[cas_pkg::STK_MAC] = 1;
      if (name inside {"VRND", "VMULR", "VCMULR"}) begin
        entry.data = result;
        vw_list.push_back(entry);
      end else begin
        entry.data = acc_new[127:0];
        vw_list.push_back(entry);
        entry.addr = (d.vd + 1) % 32;
        entry.data = acc_new[255:128];
        vw_list.push_back(entry);
      end
      return;
    end

    // Turbo extrinsic
    if (name == "VEXT") begin
      logic [31:0] rs = r[16+int'(d.f4)];
      longint lp = longint'($signed(rs[31:16]));
      longint best[2];
      int lane_index = int'(d.pred);
      bit lane_flag = 0;
      for (int u = 0; u < 2; u++) begin
        for (int state = 0; state < 8; state++) begin
          longint metric = lane(
              va, state
          ) + trellis_par[state][u] * lp + lane(
              vb, trellis_next[state][u]
          );
          if (state == 0 || metric > best[u]) best[u] = metric;
        end
      end
      if (tmask[lane_index]) begin
        result[16*lane_index+:16] = 16'(sat(best[1] - best[0], 16, lane_flag));
        if (lane_flag) flags[cas_pkg::STK_TURBO] = 1;
      end
      entry.data = result;
      vw_list.push_back(entry);
      return;
    end

    // Viterbi add-compare-select, with no mask and no flag
    if (name == "VVACS") begin
      vvacs(d, sw_list, vw_list);
      return;
    end

    if (name == "VFFT4") begin
      vfft4(d, mask, vw_list, flags);
      return;
    end

    // V1 permutes
    if (d.entry.op >= 6'h20 && d.entry.op <= 6'h29) begin
      logic [15:0] out[8];
      int h = int'(d.f4[0]);
      int sel = int'(d.f4[2:0]);
      if (name == "VEXTR") begin
        if (mask[sel]) begin
          entry.data = {96'd0, 32'(lane(va, sel))};
          sw_list.push_back(entry);
        end
        return;
      end
      for (int i = 0; i < 8; i++) out[i] = old[16*i+:16];
      for (int j = 0; j < 4; j++) begin
        case (name)
          "VILV": begin
            out[2*j]   = va[16*(j+4*h)+:16];
            out[2*j+1] = vb[16*(j+4*h)+:16];
          end
          "VDILV": begin
            out[j]   = va[16*(2*j+h)+:16];
            out[j+4] = vb[16*(2*j+h)+:16];
          end
          default: ;
        endcase
      end
      case (name)
        "VCILV": begin
          int h2 = 2 * h;
          logic [31:0] element[4];
          element[0] = va[32*h2+:32];
          element[1] = vb[32*h2+:32];
          element[2] = va[32*(h2+1)+:32];
          element[3] = vb[32*(h2+1)+:32];
          for (int k = 0; k < 4; k++) {out[2*k+1], out[2*k]} = element[k];
        end
        "VCDILV": begin
          logic [31:0] element[4];
          element[0] = va[32*h+:32];
          element[1] = va[32*(2+h)+:32];
          element[2] = vb[32*h+:32];
          element[3] = vb[32*(2+h)+:32];
          for (int k = 0; k < 4; k++) {out[2*k+1], out[2*k]} = element[k];
        end
        "VROT":   for (int i = 0; i < 8; i++) out[i] = va[16*((i+sel)%8)+:16];
        "VSPLAT": for (int i = 0; i < 8; i++) out[i] = va[16*sel+:16];
        "VINS":   out[sel] = r[d.va][15:0];
        "VPERM":  for (int i = 0; i < 8; i++) out[i] = va[16*int'(vb[16*i+:3])+:16];
        "VREV":   for (int i = 0; i < 8; i++) out[i] = va[16*(7-i)+:16];
        default:  ;
      endcase
      for (int i = 0; i < 8; i++) if (mask[i]) result[16*i+:16] = out[i];
      entry.data = result;
      vw_list.push_back(entry);
      return;
    end

    // Soft-bit pack and unpack
    if (d.entry.op >= 6'h30 && d.entry.op <= 6'h35) begin
      int width = (name inside {"VPACK8", "VUNPK8"}) ? 8 : (name inside {"VPACK6", "VUNPK6"}) ? 6 : 4;
      longint limit = (longint'(1) <<< (width - 1)) - 1;
      if (d.entry.op <= 6'h32) begin
        result = '0;
        for (int j = 0; j < 16; j++) begin
          longint x = (j < 8) ? lane(va, j) : lane(vb, j - 8);
          longint magnitude = (x < 0) ? -x : x;
          longint half = (shift > 0) ? (longint'(1) <<< (shift - 1)) : 0;
          longint q = (magnitude + half) >>> shift;
          logic [7:0] bits;
          if (!mask[j%8]) continue;
          if (q > limit) begin
            q = limit;
            pack_flag = 1;
          end
          if (x < 0) q = -q;
          bits = 8'(q);
          for (int bit_index = 0; bit_index < width; bit_index++)
          result[width*j+bit_index] = bits[bit_index];
        end
      end else begin
        int group = int'(d.vb[0]);
        for (int i = 0; i < 8; i++) begin
          logic [7:0] bits = '0;
          longint q;
          bit lane_flag = 0;
          for (int bit_index = 0; bit_index < width; bit_index++)
          bits[bit_index] = va[8*width*group+width*i+bit_index];
          q = longint'($signed(bits << (8 - width))) >>> (8 - width);
          if (mask[i]) begin
            result[16*i+:16] = 16'(sat(q * (longint'(1) <<< shift), 16, lane_flag));
            if (lane_flag) pack_flag = 1;
          end
        end
      end
      if (pack_flag) flags[cas_pkg::STK_PACK] = 1;
      entry.data = result;
      vw_list.push_back(entry);
      return;
    end

    // Forward and backward ACS
    begin
      logic [31:0] rs = r[d.vb];
      longint lsa = longint'($signed(rs[15:0]));
      longint lp = longint'($signed(rs[31:16]));
      longint metric[8];
      bit seen[8];
      for (int state = 0; state < 8; state++) seen[state] = 0;
      for (int state = 0; state < 8; state++) begin
        for (int u = 0; u < 2; u++) begin
          longint gamma = u * lsa + trellis_par[state][u] * lp;
          if (name == "VACSF") begin
            int next = trellis_next[state][u];
            longint candidate = lane(va, state) + gamma;
            if (!seen[next] || candidate > metric[next]) metric[next] = candidate;
            seen[next] = 1;
          end else begin
            longint candidate = lane(va, trellis_next[state][u]) + gamma;
            if (!seen[state] || candidate > metric[state]) metric[state] = candidate;
            seen[state] = 1;
          end
        end
      end
      for (int state = 0; state < 8; state++) begin
        bit lane_flag = 0;
        longint z = sat(metric[state] - metric[0], 16, lane_flag);
        if (mask[state]) begin
          result[16*state+:16] = 16'(z);
          if (lane_flag) turbo_flag = 1;
        end
      end
      if (turbo_flag) flags[cas_pkg::STK_TURBO] = 1;
      entry.data = result;
      vw_list.push_back(entry);
    end
  endfunction
endclass

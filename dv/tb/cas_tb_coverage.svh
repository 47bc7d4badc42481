// ============================================================================
// cas_tb_coverage.svh : functional cover points of committed bundles
// ============================================================================
class cas_coverage;
  // Conditions met by an interrupt entry
  localparam int CTX_PLAIN = 0;
  localparam int CTX_FAULT = 1;
  localparam int CTX_LOOP_END = 2;
  localparam int CTX_MASKED_TAIL = 3;
  localparam int CTX_REFUSAL = 4;
  localparam int CTX_HOLD = 5;
  localparam int CTX_WFI = 6;
  localparam int CTX_TVEC = 7;

  // Scenarios a test declares while it raises interrupts
  localparam int SCENARIO_NONE = 0;
  localparam int SCENARIO_REFUSAL = 1;
  localparam int SCENARIO_HOLD = 2;

  int syllables;
  int slot_mix;
  int cause;
  int tail_ones;
  bit loop_back;
  bit setup_elem;
  int setup_count;
  int align;
  int bank;
  int size;
  bit store;
  int distance;
  bit vector_source;
  int bundle_index;
  int scalar_written[32];
  int vector_written[32];
  int samples;
  int irq_source;
  int irq_depth;
  int irq_context;
  int irq_entries;

  // VVACS facts
  localparam int SOURCE_LOWER = 0;
  localparam int SOURCE_UPPER = 1;
  localparam int SOURCE_SOFT = 2;
  localparam int FORM_ODD_PAIR = 0;
  localparam int FORM_PAST_V31 = 1;
  localparam int FORM_BIT2 = 2;
  localparam int FORM_CONFLICT = 3;

  int          vvacs_group;
  logic [15:0] vvacs_decisions;
  bit          vvacs_wrap15;
  bit          vvacs_wrap16;
  bit          vvacs_compare_wrap;
  bit          vvacs_masked_tail;
  int          vvacs_source;
  int          vvacs_distance;
  bit          vvacs_producer;
  int          vvacs_form;
  bit          scalar_by_vvacs[32];
  bit          vector_by_vvacs[32];

  // VFFT4 facts
  localparam int FFT_VA = 0;
  localparam int FFT_VA_ODD = 1;
  localparam int FFT_VB = 2;
  localparam int FFT_VB_ODD = 3;
  localparam int FFT_DEST = 4;
  localparam int MASK_NONE = 0;
  localparam int MASK_PREDICATE = 1;
  localparam int MASK_TAIL = 2;
  localparam int MASK_BOTH = 3;
  localparam int MASK_ALL = 4;
  localparam int HIDDEN_OTHER_HALF = 0;
  localparam int HIDDEN_DISABLED = 1;
  localparam int FFT_ODD_VD = 0;
  localparam int FFT_ODD_VA = 1;
  localparam int FFT_ODD_VB = 2;
  localparam int FFT_CONFLICT = 3;

  int fft_half;
  int fft_inverse;
  int fft_shift;
  int fft_masking;
  int fft_part;
  int fft_hidden;
  int fft_source;
  int fft_distance;
  bit fft_producer;
  int fft_form;
  bit vector_by_fft[32];

  // QPP facts
  localparam int QPP_MISALIGNED = 1;
  localparam int QPP_RANGE = 2;
  localparam int QPP_RESIDUE = 3;
  localparam int QPP_DTCM = 4;
  localparam int QPP_MPU = 5;
  localparam int FLUSH_MISPREDICT = 0;
  localparam int FLUSH_TRAP = 1;
  localparam int FLUSH_RETT = 2;
  localparam int FLUSH_SYNC = 3;
  localparam int FLUSH_STEP = 4;
  localparam int FLUSH_TAIL = 5;
  localparam int FLUSH_INTERRUPT = 6;
  localparam int FLUSH_FAULT = 7;

  localparam int SKIP_ACCESS = 0;
  localparam int SKIP_SETUP = 1;
  localparam int SKIP_READBACK = 2;

  bit qpp_e_nonzero;
  bit qpp_h_varies;
  bit qpp_no_lane;
  int qpp_check;
  int qpp_flush;
  bit vextr_v0;
  bit after_element_loopr;
  int qpp_skip_kind;
  bit qpp_skip_predicted;
  int qpp_loop_depth;
  bit qpp_loop_tail;
  bit qpp_loop_back;

  // The simulator does not take ignored values out of an array bin, so the
  // array bins below list the reachable values and the ignore bins only name
  // the rest. The first load-store syllable of a bundle always goes to LS0,
  // so LS1 (bit 2) never appears without LS0 (bit 1). Loop setup and
  // loop-back never leave an element loop active with COUNT 0, so a tail mask
  // has at least one lane. Only a direct write of the loop registers could
  // make an empty mask, and no test makes one.
  covergroup bundle_cg;
    cp_syllables: coverpoint syllables {bins count[] = {[1 : 5]};}
    cp_slots: coverpoint slot_mix {
      bins mix[] = {1, 2, 3, 6, 7, 8, 9, 10, 11, 14, 15, 16, 17, 18, 19, 22, 23, 24, 25, 26, 27, 30,
                    31};
      ignore_bins ls1_alone = {4, 5, 12, 13, 20, 21, 28, 29};
    }
    cp_tail: coverpoint tail_ones {bins lanes[] = {[1 : 8]}; ignore_bins no_lane = {0};}
    cp_loop_back: coverpoint loop_back;
    x_syllables_loop: cross cp_syllables, cp_loop_back;
  endgroup

  covergroup trap_cg;
    cp_cause: coverpoint cause {bins code[] = {1, 2, 3, 4, 5, 6, 7, 8, 9};}
  endgroup

  covergroup loop_cg;
    cp_element: coverpoint setup_elem;
    cp_count: coverpoint setup_count {
      bins zero = {0};
      bins one = {1};
      bins five = {5};
      bins eight = {8};
      bins thirteen = {13};
      bins other = default;
    }
    x_mode_count: cross cp_element, cp_count;
  endgroup

  // Misaligned accesses are sampled from the bundles they make trap
  covergroup access_cg;
    cp_align: coverpoint align {bins offset[] = {[0 : 15]};}
    cp_bank: coverpoint bank {bins number[] = {[0 : 7]};}
    cp_size: coverpoint size {bins bytes[] = {1, 2, 4, 8, 16};}
    cp_store: coverpoint store;
    x_size_align: cross cp_size, cp_align;
    x_store_bank: cross cp_store, cp_bank;
  endgroup

  covergroup hazard_cg;
    cp_distance: coverpoint distance {bins near[] = {[1 : 8]}; bins far = {[9 : 1000000]};}
    cp_kind: coverpoint vector_source;
    x_distance_kind: cross cp_distance, cp_kind;
  endgroup

  // Interrupt entries. The fault bin is sampled when the bundle that an
  // entry replaced faults after the return, and the WFI bin also when a WFI
  // with IE clear wakes without an entry.
  covergroup irq_cg;
    cp_source: coverpoint irq_source {bins source[] = {[0 : 24]};}
    cp_depth: coverpoint irq_depth {bins depth[] = {[1 : 3]};}
  endgroup

  covergroup irq_context_cg;
    cp_context: coverpoint irq_context {
      bins plain = {CTX_PLAIN};
      bins fault = {CTX_FAULT};
      bins loop_end = {CTX_LOOP_END};
      bins masked_tail = {CTX_MASKED_TAIL};
      bins refusal = {CTX_REFUSAL};
      bins hold = {CTX_HOLD};
      bins wfi = {CTX_WFI};
      bins tvec = {CTX_TVEC};
    }
  endgroup

  // VVACS. A source distance counts traced bundles since the last write of
  // the register, and the producer bin tells whether that write was a VVACS.
  covergroup vvacs_cg;
    cp_group: coverpoint vvacs_group {bins group[] = {[0 : 3]};}
    cp_decisions: coverpoint vvacs_decisions {
      bins none = {16'h0000};
      bins all = {16'hFFFF};
      bins mixed = {[16'h0001 : 16'hFFFE]};
    }
    cp_wrap15: coverpoint vvacs_wrap15;
    cp_wrap16: coverpoint vvacs_wrap16;
    cp_compare_wrap: coverpoint vvacs_compare_wrap;
    cp_masked_tail: coverpoint vvacs_masked_tail;
  endgroup

  covergroup vvacs_source_cg;
    cp_source: coverpoint vvacs_source {
      bins lower = {SOURCE_LOWER};
      bins upper = {SOURCE_UPPER};
      bins soft_bits = {SOURCE_SOFT};
    }
    cp_distance: coverpoint vvacs_distance {bins near[] = {[1 : 3]}; bins more = {[4 : 1000000]};}
    cp_producer: coverpoint vvacs_producer;
    x_source_distance_producer: cross cp_source, cp_distance, cp_producer;
  endgroup

  covergroup vvacs_illegal_cg;
    cp_form: coverpoint vvacs_form {
      bins odd_pair = {FORM_ODD_PAIR};
      bins past_v31 = {FORM_PAST_V31};
      bins bit2 = {FORM_BIT2};
      bins conflict = {FORM_CONFLICT};
    }
  endgroup

  // VFFT4. A clamp counts only on a written part of an enabled lane, and
  // the hidden bins take clamps that must not set STICKY.
  covergroup fft_cg;
    cp_half: coverpoint fft_half {bins half[] = {0, 1};}
    cp_direction: coverpoint fft_inverse {bins forward = {0}; bins inverse = {1};}
    cp_shift: coverpoint fft_shift {bins shift[] = {[0 : 3]};}
    cp_masking: coverpoint fft_masking {
      bins none = {MASK_NONE};
      bins predicate = {MASK_PREDICATE};
      bins tail = {MASK_TAIL};
      bins both = {MASK_BOTH};
      bins all_lanes = {MASK_ALL};
    }
    x_form: cross cp_half, cp_direction, cp_shift;
  endgroup

  covergroup fft_clamp_cg;
    cp_part: coverpoint fft_part {
      bins y0_real = {0};
      bins y0_imaginary = {1};
      bins y1_real = {2};
      bins y1_imaginary = {3};
      bins y2_real = {4};
      bins y2_imaginary = {5};
      bins y3_real = {6};
      bins y3_imaginary = {7};
    }
  endgroup

  covergroup fft_hidden_cg;
    cp_hidden: coverpoint fft_hidden {
      bins other_half = {HIDDEN_OTHER_HALF};
      bins disabled_lane = {HIDDEN_DISABLED};
    }
  endgroup

  covergroup fft_source_cg;
    cp_source: coverpoint fft_source {
      bins va = {FFT_VA};
      bins va_odd = {FFT_VA_ODD};
      bins vb = {FFT_VB};
      bins vb_odd = {FFT_VB_ODD};
      bins destination = {FFT_DEST};
    }
    cp_distance: coverpoint fft_distance {bins near[] = {[1 : 3]}; bins more = {[4 : 1000000]};}
    cp_producer: coverpoint fft_producer;
    x_source_distance: cross cp_source, cp_distance;
    x_source_producer: cross cp_source, cp_producer {
      ignore_bins destination = binsof (cp_source) intersect {FFT_DEST};
    }
  endgroup

  covergroup fft_illegal_cg;
    cp_form: coverpoint fft_form {
      bins odd_vd = {FFT_ODD_VD};
      bins odd_va = {FFT_ODD_VA};
      bins odd_vb = {FFT_ODD_VB};
      bins conflict = {FFT_CONFLICT};
    }
  endgroup

  // QPP accesses that commit, and the check that refused one that faulted
  covergroup qpp_cg;
    cp_e_nonzero: coverpoint qpp_e_nonzero {bins zero = {0}; bins nonzero = {1};}
    cp_h_varies: coverpoint qpp_h_varies {bins equal = {0}; bins varies = {1};}
    cp_no_lane: coverpoint qpp_no_lane {bins lanes = {0}; bins no_lane = {1};}
  endgroup

  covergroup qpp_fault_cg;
    cp_check: coverpoint qpp_check {
      bins misaligned = {QPP_MISALIGNED};
      bins range = {QPP_RANGE};
      bins residue = {QPP_RESIDUE};
      bins dtcm_window = {QPP_DTCM};
      bins mpu_window = {QPP_MPU};
    }
  endgroup

  // A flush caused by a bundle that holds a QPP syllable. The tail bin takes
  // the first body bundle after an element-mode LOOPR whose first trip is
  // masked, which is the bundle that the commit check refetches when fetch
  // aligned it before the count arrived. Steps are sampled by the tests.
  covergroup qpp_flush_cg;
    cp_flush: coverpoint qpp_flush {
      bins mispredict = {FLUSH_MISPREDICT};
      bins trap = {FLUSH_TRAP};
      bins rett = {FLUSH_RETT};
      bins synchronizing = {FLUSH_SYNC};
      bins step = {FLUSH_STEP};
      bins tail_refetch = {FLUSH_TAIL};
      bins interrupt = {FLUSH_INTERRUPT};
      bins fault = {FLUSH_FAULT};
    }
  endgroup

  // A taken forward branch over a QPP syllable, by the kind of syllable and
  // by whether fetch predicted the branch
  covergroup qpp_skip_cg;
    cp_kind: coverpoint qpp_skip_kind {
      bins access = {SKIP_ACCESS};
      bins setup = {SKIP_SETUP};
      bins readback = {SKIP_READBACK};
    }
    cp_predicted: coverpoint qpp_skip_predicted {bins mispredicted = {0}; bins predicted = {1};}
    x_kind_predicted: cross cp_kind, cp_predicted;
  endgroup

  // A committed VLDQ or VSTQ inside the body of an active hardware loop
  covergroup qpp_loop_cg;
    cp_depth: coverpoint qpp_loop_depth {bins one = {1}; bins nested = {2};}
    cp_tail: coverpoint qpp_loop_tail {bins full = {0}; bins masked = {1};}
    cp_loop_back: coverpoint qpp_loop_back {bins body = {0}; bins loop_back = {1};}
  endgroup

  covergroup vextr_v0_cg;
    cp_vextr_v0: coverpoint vextr_v0 {bins committed = {1};}
  endgroup

  covergroup nest_fault_cg;
    cp_nest_fault: coverpoint cause {bins nest_fault = {10};}
  endgroup

  function new();
    irq_cg         = new();
    irq_context_cg = new();
    nest_fault_cg  = new();
    bundle_cg = new();
    trap_cg   = new();
    loop_cg   = new();
    access_cg = new();
    hazard_cg = new();
    vvacs_cg         = new();
    vvacs_source_cg  = new();
    vvacs_illegal_cg = new();
    fft_cg           = new();
    fft_clamp_cg     = new();
    fft_hidden_cg    = new();
    fft_source_cg    = new();
    fft_illegal_cg   = new();
    qpp_cg           = new();
    qpp_fault_cg     = new();
    qpp_flush_cg     = new();
    qpp_skip_cg      = new();
    qpp_loop_cg      = new();
    vextr_v0_cg      = new();
    foreach (scalar_written[index]) begin
      scalar_written[index] = -1000;
      vector_written[index] = -1000;
    end
  endfunction

  function void sample_irq_context(int condition);
    irq_context = condition;
    irq_context_cg.sample();
  endfunction

  function void sample_irq(int source, int depth, bit masked_tail, bit loop_end, bit wfi_wake,
                           bit after_tvec, int scenario);
    bit plain = 1;
    irq_entries++;
    irq_source = source;
    irq_depth  = depth;
    irq_cg.sample();
    if (masked_tail) sample_irq_context(CTX_MASKED_TAIL);
    if (loop_end) sample_irq_context(CTX_LOOP_END);
    if (wfi_wake) sample_irq_context(CTX_WFI);
    if (after_tvec) sample_irq_context(CTX_TVEC);
    if (scenario == SCENARIO_REFUSAL) sample_irq_context(CTX_REFUSAL);
    if (scenario == SCENARIO_HOLD) sample_irq_context(CTX_HOLD);
    if (masked_tail || loop_end || wfi_wake || after_tvec || scenario != SCENARIO_NONE) plain = 0;
    if (plain) sample_irq_context(CTX_PLAIN);
  endfunction

  function void source(int index, bit vector);
    int written = vector ? vector_written[index] : scalar_written[index];
    distance      = bundle_index - written;
    vector_source = vector;
    if (distance > 0 && distance < 1000) hazard_cg.sample();
  endfunction

  function void vvacs_read(int kind, int index, bit vector);
    vvacs_source   = kind;
    vvacs_distance = bundle_index - (vector ? vector_written[index] : scalar_written[index]);
    vvacs_producer = vector ? vector_by_vvacs[index] : scalar_by_vvacs[index];
    if (vvacs_distance > 0 && vvacs_distance < 1000) vvacs_source_cg.sample();
  endfunction

  static function bit is_vvacs(logic [31:0] word);
    return word[30:28] == 3'd2 && word[27:22] == 6'h31;
  endfunction

  static function bit is_fft(logic [31:0] word);
    return word[30:28] == 3'd2 && word[27:22] == 6'h32;
  endfunction

  // The destination distance counts from the last write of either register
  function void fft_read(int kind, int index);
    int written = vector_written[index];
    fft_source   = kind;
    fft_producer = vector_by_fft[index];
    if (kind == FFT_DEST && vector_written[(index+1)%32] > written)
      written = vector_written[(index+1)%32];
    fft_distance = bundle_index - written;
    if (fft_distance > 0 && fft_distance < 1000) fft_source_cg.sample();
  endfunction

  function void sample_fft(cas_commit rec, logic [31:0] word);
    int half = int'(rec.fft_form[3]);
    logic [7:0] tail = rec.tail_mask;
    fft_half    = half;
    fft_inverse = int'(rec.fft_form[2]);
    fft_shift   = int'(rec.fft_form[1:0]);
    if (rec.fft_mask == 8'h00) fft_masking = MASK_ALL;
    else if (rec.fft_mask == 8'hFF) fft_masking = MASK_NONE;
    else if (tail == 8'hFF) fft_masking = MASK_PREDICATE;
    else if (rec.fft_mask == tail) fft_masking = MASK_TAIL;
    else fft_masking = MASK_BOTH;
    fft_cg.sample();
    for (int index = 0; index < 8; index++) begin
      bit written = (index / 4 == half);
      if (rec.fft_clamp[index] && written) begin
        fft_part = index;
        fft_clamp_cg.sample();
      end
      if (rec.fft_clamp[index] && !written) begin
        fft_hidden = HIDDEN_OTHER_HALF;
        fft_hidden_cg.sample();
      end
      if (rec.fft_clamp_disabled[index] && written) begin
        fft_hidden = HIDDEN_DISABLED;
        fft_hidden_cg.sample();
      end
    end
    fft_read(FFT_VA, int'(word[16:12]));
    fft_read(FFT_VA_ODD, int'(word[16:12]) + 1);
    fft_read(FFT_VB, int'(word[11:7]));
    fft_read(FFT_VB_ODD, int'(word[11:7]) + 1);
    fft_read(FFT_DEST, int'(word[21:17]));
  endfunction

  function void sample_qpp_flush(int cause);
    qpp_flush = cause;
    qpp_flush_cg.sample();
  endfunction

  static function bit is_qpp(logic [31:0] word);
    return word[30:28] == 3'd1 && word[27:25] == 3'b010;
  endfunction

  // Mispredicted branch: a taken branch without the hint, a hinted one not
  // taken, or an indirect jump
  function bit mispredicted(cas_commit rec);
    logic [31:0] fallthrough = rec.pc + 32'(4 * rec.syllables);
    foreach (rec.names[index]) begin
      string name = rec.names[index];
      if (name inside {"JR", "CALLR"}) return 1;
      if (name inside {"BEQ", "BNE", "BLT", "BGE", "BLTU", "BGEU"} && rec.next_pc != fallthrough)
        return 1;
      if (name inside {"BEQ.T", "BNE.T", "BLT.T", "BGE.T", "BLTU.T", "BGEU.T"} &&
          rec.next_pc == fallthrough)
        return 1;
    end
    return 0;
  endfunction

  function bit synchronizing(cas_commit rec);
    foreach (rec.access[slot]) begin
      logic [15:0] offset = rec.access[slot].addr[15:0];
      if (!rec.access[slot].valid || !rec.access[slot].control || !rec.access[slot].store)
        continue;
      if (offset[15:12] inside {cas_pkg::PAGE_LOOP, cas_pkg::PAGE_MPU}) return 1;
      if (offset[15:12] == cas_pkg::PAGE_TRAP &&
          offset[11:0] inside {cas_pkg::TRAP_STATUS, cas_pkg::TRAP_TVEC, cas_pkg::TRAP_DOMAIN})
        return 1;
    end
    return 0;
  endfunction

  function void sample_qpp(cas_commit rec);
    bit loopr = 0;
    foreach (rec.names[index]) if (rec.names[index] == "LOOPR") loopr = 1;
    if (rec.commit && rec.qpp_access) begin
      qpp_e_nonzero = rec.qpp_e_nonzero;
      qpp_h_varies  = rec.qpp_h_varies;
      qpp_no_lane   = rec.qpp_no_lane;
      qpp_cg.sample();
    end
    if (rec.trap && rec.qpp_check != 0) begin
      qpp_check = rec.qpp_check;
      qpp_fault_cg.sample();
    end
    if (rec.commit && rec.vextr_v0) begin
      vextr_v0 = 1;
      vextr_v0_cg.sample();
    end
    if (rec.commit && rec.qpp_skipped != 0) begin
      qpp_skip_predicted = !mispredicted(rec);
      for (int kind = SKIP_ACCESS; kind <= SKIP_READBACK; kind++) begin
        if (!rec.qpp_skipped[kind]) continue;
        qpp_skip_kind = kind;
        qpp_skip_cg.sample();
      end
    end
    if (rec.commit && rec.qpp_access && rec.loop_depth > 0) begin
      qpp_loop_depth = rec.loop_depth;
      qpp_loop_tail  = (rec.tail_mask != 8'hFF);
      qpp_loop_back  = rec.loop_back;
      qpp_loop_cg.sample();
    end
    if (rec.qpp_replaced) sample_qpp_flush(FLUSH_INTERRUPT);
    if (rec.qpp) begin
      if (rec.trap && !rec.commit) sample_qpp_flush(FLUSH_FAULT);
      if (rec.commit && mispredicted(rec)) sample_qpp_flush(FLUSH_MISPREDICT);
      if (rec.commit && rec.names.size() > 0) begin
        foreach (rec.names[index]) begin
          if (rec.names[index] == "TRAP") sample_qpp_flush(FLUSH_TRAP);
          if (rec.names[index] == "RETT") sample_qpp_flush(FLUSH_RETT);
        end
      end
      if (rec.commit && synchronizing(rec)) sample_qpp_flush(FLUSH_SYNC);
      if (rec.commit && after_element_loopr && rec.tail_mask != 8'hFF)
        sample_qpp_flush(FLUSH_TAIL);
    end
    after_element_loopr = rec.commit && loopr && rec.setup && rec.setup_elem;
  endfunction

  function void sample (cas_commit rec);
    samples++;
    bundle_index++;
    syllables = rec.syllables;
    slot_mix  = 0;
    foreach (rec.slot_used[slot]) if (rec.slot_used[slot]) slot_mix |= 1 << slot;
    tail_ones = $countones(rec.tail_mask);
    loop_back = rec.loop_back;
    bundle_cg.sample();
    if (rec.trap) begin
      cause = int'(rec.cause);
      if (rec.cause == cas_pkg::CAUSE_NEST_FAULT) nest_fault_cg.sample();
      else trap_cg.sample();
    end
    if (rec.setup) begin
      setup_elem  = rec.setup_elem;
      setup_count = int'(rec.setup_count);
      loop_cg.sample();
    end
    foreach (rec.access[slot]) begin
      if (rec.access[slot].valid && !rec.access[slot].control) begin
        align = int'(rec.access[slot].addr[3:0]);
        bank  = int'(rec.access[slot].addr[5:3]);
        size  = rec.access[slot].size;
        store = rec.access[slot].store;
        access_cg.sample();
      end
    end

    // Sources of scalar and vector syllables against earlier writes
    foreach (rec.words[index]) begin
      logic [31:0] word = rec.words[index];
      case (word[30:28])
        3'd0: begin
          source(int'(word[16:12]), 0);
          if (word[27:22] < 6'h18) source(int'(word[11:7]), 0);
        end
        3'd1: begin
          if (!is_qpp(word)) source(int'(word[16:12]), 0);
          else if (word[27:22] == 6'h12) begin
            source(int'(word[16:12]), 0);
            source(int'(word[11:7]), 0);
          end else if (word[27:22] inside {6'h11, 6'h13, 6'h14}) begin
            source(int'(word[21:17]), 1);
          end
        end
        3'd2, 3'd3: begin
          if (is_vvacs(word)) begin
            source(int'(word[16:12]), 1);
            source(int'(word[11:7]), 0);
            if (word[16:12] < 5'd28) begin
              source(int'(word[16:12]) + 4, 1);
              if (rec.commit) begin
                vvacs_read(SOURCE_LOWER, int'(word[16:12]), 1);
                vvacs_read(SOURCE_UPPER, int'(word[16:12]) + 4, 1);
                vvacs_read(SOURCE_SOFT, int'(word[11:7]), 0);
              end
            end
            continue;
          end
          source(int'(word[16:12]), 1);
          source(int'(word[11:7]), 1);
          if (is_fft(word) && !word[12] && !word[7]) begin
            source(int'(word[16:12]) + 1, 1);
            source(int'(word[11:7]) + 1, 1);
          end
        end
        default: ;
      endcase
    end
    sample_qpp(rec);

    // VVACS results and illegal forms
    if (rec.commit && rec.vvacs) begin
      foreach (rec.words[index]) begin
        if (is_vvacs(rec.words[index])) vvacs_group = int'(rec.words[index][1:0]);
      end
      vvacs_decisions    = rec.vvacs_decisions;
      vvacs_wrap15       = rec.vvacs_wrap15;
      vvacs_wrap16       = rec.vvacs_wrap16;
      vvacs_compare_wrap = rec.vvacs_compare_wrap;
      vvacs_masked_tail  = (rec.tail_mask != 8'hFF);
      vvacs_cg.sample();
    end
    if (rec.commit && rec.fft) begin
      foreach (rec.words[index]) if (is_fft(rec.words[index])) sample_fft(rec, rec.words[index]);
    end
    if (rec.trap && rec.cause == cas_pkg::CAUSE_ILLEGAL) begin
      foreach (rec.words[index]) begin
        logic [31:0] word = rec.words[index];
        if (!is_fft(word)) continue;
        if (word[17]) fft_form = FFT_ODD_VD;
        else if (word[12]) fft_form = FFT_ODD_VA;
        else if (word[7]) fft_form = FFT_ODD_VB;
        else fft_form = FFT_CONFLICT;
        fft_illegal_cg.sample();
      end
      foreach (rec.words[index]) begin
        logic [31:0] word = rec.words[index];
        if (!is_vvacs(word)) continue;
        if (word[17]) vvacs_form = FORM_ODD_PAIR;
        else if (word[16:12] >= 5'd28) vvacs_form = FORM_PAST_V31;
        else if (word[2]) vvacs_form = FORM_BIT2;
        else vvacs_form = FORM_CONFLICT;
        vvacs_illegal_cg.sample();
      end
    end

    if (rec.commit) begin
      foreach (rec.sw[index]) begin
        scalar_written[rec.sw[index].addr]  = bundle_index;
        scalar_by_vvacs[rec.sw[index].addr] = 0;
      end
      foreach (rec.vw[index]) begin
        vector_written[rec.vw[index].addr]  = bundle_index;
        vector_by_vvacs[rec.vw[index].addr] = 0;
        vector_by_fft[rec.vw[index].addr]   = 0;
      end
      foreach (rec.words[index]) begin
        logic [31:0] word = rec.words[index];
        if (!is_fft(word)) continue;
        vector_by_fft[word[21:17]]           = 1;
        vector_by_fft[int'(word[21:17]) + 1] = 1;
      end
      foreach (rec.words[index]) begin
        logic [31:0] word = rec.words[index];
        if (!is_vvacs(word)) continue;
        vector_by_vvacs[word[21:17]]           = 1;
        vector_by_vvacs[int'(word[21:17]) + 1] = 1;
        scalar_by_vvacs[16+int'(word[6:3])]    = 1;
      end
    end
  endfunction
endclass

// ============================================================================
// cas_steer.sv : syllable steering and bundle rules
// ============================================================================
module cas_steer
  import cas_pkg::*;
  import cas_decode_pkg::*;
#(
    parameter bit BUILD_M = 1'b1
) (
    input  fbundle_t                                   fb,
    input  logic                                       priv,
    input  logic     [DBG_BREAKPOINTS-1:0]             bp_en,
    input  logic     [DBG_BREAKPOINTS-1:0][ADDR_W-1:0] bp_addr,
    output bundle_t                                    bundle
);

  // --------------------------------------------------------------------------
  // Steering by class
  // --------------------------------------------------------------------------
  logic [MAX_SYL-1:0]            in_bundle;
  logic [  SLOTS-1:0]            slot_present;
  logic [  SLOTS-1:0][SYL_W-1:0] slot_syl;
  logic                          slot_overflow;
  logic                          class_bad;

  always_comb begin
    slot_present  = '0;
    slot_syl      = '0;
    slot_overflow = 1'b0;
    class_bad     = 1'b0;
    for (int i = 0; i < MAX_SYL; i++) begin
      in_bundle[i] = (3'(i) < fb.nsyl);
      if (in_bundle[i]) begin
        case (syl_class_e'(fb.syl[i][30:28]))
          CLS_S: begin
            slot_overflow |= slot_present[SLOT_S];
            slot_present[SLOT_S] = 1'b1;
            slot_syl[SLOT_S]     = fb.syl[i];
          end
          CLS_LS: begin
            if (!slot_present[SLOT_LS0]) begin
              slot_present[SLOT_LS0] = 1'b1;
              slot_syl[SLOT_LS0]     = fb.syl[i];
            end else begin
              slot_overflow |= slot_present[SLOT_LS1];
              slot_present[SLOT_LS1] = 1'b1;
              slot_syl[SLOT_LS1]     = fb.syl[i];
            end
          end
          CLS_V0: begin
            slot_overflow |= slot_present[SLOT_V0];
            slot_present[SLOT_V0] = 1'b1;
            slot_syl[SLOT_V0]     = fb.syl[i];
          end
          CLS_V1: begin
            slot_overflow |= slot_present[SLOT_V1];
            slot_present[SLOT_V1] = 1'b1;
            slot_syl[SLOT_V1]     = fb.syl[i];
          end
          default: class_bad = 1'b1;
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot decoders
  // --------------------------------------------------------------------------
  slot_dec_t [SLOTS-1:0] dec;
  logic                  user_privileged;
  logic                  full_tail;

  assign full_tail = &fb.tail_mask;

  cas_dec_s u_dec_s (
      .present   (slot_present[SLOT_S]),
      .syl       (slot_syl[SLOT_S]),
      .nsyl      (fb.nsyl),
      .priv      (priv),
      .dec       (dec[SLOT_S]),
      .privileged(user_privileged)
  );

  cas_dec_ls u_dec_ls0 (
      .present  (slot_present[SLOT_LS0]),
      .syl      (slot_syl[SLOT_LS0]),
      .full_tail(full_tail),
      .dec      (dec[SLOT_LS0])
  );

  cas_dec_ls u_dec_ls1 (
      .present  (slot_present[SLOT_LS1]),
      .syl      (slot_syl[SLOT_LS1]),
      .full_tail(full_tail),
      .dec      (dec[SLOT_LS1])
  );

  cas_dec_v #(
      .IS_V1  (1'b0),
      .BUILD_M(BUILD_M)
  ) u_dec_v0 (
      .present(slot_present[SLOT_V0]),
      .syl    (slot_syl[SLOT_V0]),
      .dec    (dec[SLOT_V0])
  );

  cas_dec_v #(
      .IS_V1  (1'b1),
      .BUILD_M(BUILD_M)
  ) u_dec_v1 (
      .present(slot_present[SLOT_V1]),
      .syl    (slot_syl[SLOT_V1]),
      .dec    (dec[SLOT_V1])
  );

  // --------------------------------------------------------------------------
  // Bundle rules
  // --------------------------------------------------------------------------
  logic [NUM_SREGS-1:0] s_written;
  logic [NUM_VREGS-1:0] v_written;
  logic [NUM_PREGS-1:0] p_written;
  logic                 double_write;
  logic                 syl_bad;

  always_comb begin
    logic [NUM_SREGS-1:0] s_bits;
    logic [NUM_VREGS-1:0] v_bits;
    logic [NUM_PREGS-1:0] p_bits;
    s_written    = '0;
    v_written    = '0;
    p_written    = '0;
    double_write = 1'b0;
    syl_bad      = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      syl_bad |= dec[s].present && !dec[s].legal;

      s_bits = reg_bit(dec[s].sw_en, dec[s].sw_addr);
      double_write |= |(s_written & s_bits);
      s_written |= s_bits;
      s_bits = reg_pair(dec[s].ld_en && !dec[s].ld_vec, dec[s].ld_pair, dec[s].ld_addr);
      double_write |= |(s_written & s_bits);
      s_written |= s_bits;

      v_bits = reg_pair(dec[s].vw_en, dec[s].vw_pair, dec[s].vw_addr) |
          reg_bit(dec[s].ld_en && dec[s].ld_vec, dec[s].ld_addr);
      double_write |= |(v_written & v_bits);
      v_written |= v_bits;

      p_bits = preg_bit(dec[s].pw_en, dec[s].pw_addr);
      double_write |= |(p_written & p_bits);
      p_written |= p_bits;
    end
  end

  // --------------------------------------------------------------------------
  // QPP rules
  // --------------------------------------------------------------------------
  // A gather or scatter takes every bank, so the other slot holds no load or store beside it.
  // The terms come straight from the steered syllables, in parallel with the slot decoders.
  logic [1:0] ls_memory;
  logic [1:0] ls_qpp;
  logic [1:0] ls_qpp_access;
  logic [1:0] ls_engine;
  logic       qpp_conflict;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      logic [5:0] opcode;
      opcode = slot_syl[SLOT_LS0+l][27:22];
      ls_memory[l] = slot_present[SLOT_LS0+l] && (opcode < LS_VLDQ);
      ls_qpp[l] = slot_present[SLOT_LS0+l] && (opcode >= LS_VLDQ) && (opcode <= LS_QGETH);
      ls_qpp_access[l] = slot_present[SLOT_LS0+l] && (opcode == LS_VLDQ || opcode == LS_VSTQ);
      ls_engine[l] = slot_syl[SLOT_LS0+l][QPP_ENGINE_BIT];
    end
    qpp_conflict = (ls_qpp_access[0] && (ls_memory[1] || ls_qpp_access[1])) ||
        (ls_qpp_access[1] && ls_memory[0]) || (&ls_qpp && (ls_engine[0] == ls_engine[1]));
  end

  // --------------------------------------------------------------------------
  // Bundle record
  // --------------------------------------------------------------------------
  logic illegal;
  logic bp_match;

  assign illegal = fb.no_stop || class_bad || slot_overflow || syl_bad || double_write ||
      qpp_conflict;

  always_comb begin
    bp_match = 1'b0;
    for (int b = 0; b < DBG_BREAKPOINTS; b++) bp_match |= bp_en[b] && (bp_addr[b] == fb.pc);
  end

  logic fetch_trap;
  assign fetch_trap = fb.fetch_fault || fb.fetch_error;

  always_comb begin
    bundle             = '0;
    bundle.valid       = 1'b1;
    bundle.pc          = fb.pc;
    bundle.next_pc     = fb.next_pc;
    bundle.fallthrough = fb.pc + {27'd0, fb.nsyl, 2'b00};
    bundle.tail        = fb.tail_mask;
    bundle.fetch_fault = fb.fetch_fault;
    bundle.fetch_error = fb.fetch_error;
    bundle.illegal     = illegal && !fetch_trap;
    bundle.privileged  = user_privileged && !illegal && !fetch_trap;
    bundle.bp_hit      = bp_match;
    // A faulting bundle issues nothing and reads nothing
    if (!(fetch_trap || illegal || user_privileged)) bundle.slot = dec;
  end

endmodule

// ============================================================================
// cas_scoreboard.sv : DE interlock against EX1, EX2 and loads
// ============================================================================
module cas_scoreboard
  import cas_pkg::*;
  import cas_decode_pkg::*;
(
    // Only the register fields of the bundle records are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bundle_t                    de,
    input  bundle_t                    ex1,
    input  bundle_t                    ex2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ld_tag_t [1:0][LD_TAGS-1:0] ld_tags,
    output logic                       hazard,
    output logic                       ex2_slow_hit
);

  // --------------------------------------------------------------------------
  // Register sets of the bundle in DE
  // --------------------------------------------------------------------------
  logic [NUM_SREGS-1:0] de_s_read;
  logic [NUM_VREGS-1:0] de_v_read;
  logic [NUM_PREGS-1:0] de_p_read;
  logic [NUM_SREGS-1:0] de_s_write;
  logic [NUM_VREGS-1:0] de_v_write;
  logic [NUM_VREGS-1:0] de_v_kept;
  logic                 de_sticky_read;

  always_comb begin
    de_s_read      = '0;
    de_v_read      = '0;
    de_p_read      = '0;
    de_s_write     = '0;
    de_v_write     = '0;
    de_v_kept      = '0;
    de_sticky_read = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      de_s_read |= s_reads(de.slot[s]);
      de_v_read |= v_reads(de.slot[s]);
      de_p_read |= p_reads(de.slot[s]);
      // Results written at commit, base post-increments included. Load
      // destinations are left out (see the interlock below).
      de_s_write |= reg_bit(de.slot[s].sw_en, de.slot[s].sw_addr);
      de_v_write |= reg_pair(de.slot[s].vw_en, de.slot[s].vw_pair, de.slot[s].vw_addr);
      de_sticky_read |= de.slot[s].sticky_r;
      // Lanes kept from vd come from the register file or a load, never from EX1 or EX2
      de_v_kept |= reg_bit(de.slot[s].present && de.slot[s].vd_merge, de.slot[s].vr_addr[2]);
    end
  end

  // --------------------------------------------------------------------------
  // Results not yet bypassable
  // --------------------------------------------------------------------------
  logic [NUM_SREGS-1:0] s_slow1;
  logic [NUM_VREGS-1:0] v_slow1;
  logic [NUM_PREGS-1:0] p_slow1;
  logic [NUM_SREGS-1:0] s_slow2;
  logic [NUM_VREGS-1:0] v_slow2;
  logic [NUM_PREGS-1:0] p_slow2;
  logic [NUM_SREGS-1:0] s_load;
  logic [NUM_VREGS-1:0] v_load;
  logic                 sticky_busy;

  always_comb begin
    s_slow1     = '0;
    v_slow1     = '0;
    p_slow1     = '0;
    s_slow2     = '0;
    v_slow2     = '0;
    p_slow2     = '0;
    s_load      = '0;
    v_load      = '0;
    sticky_busy = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      s_slow1 |= reg_bit(ex1.slot[s].sw_en && ex1.slot[s].sw_slow, ex1.slot[s].sw_addr);
      v_slow1 |= reg_pair(ex1.slot[s].vw_en, ex1.slot[s].vw_pair, ex1.slot[s].vw_addr);
      p_slow1 |= preg_bit(ex1.slot[s].pw_en && ex1.slot[s].pw_slow, ex1.slot[s].pw_addr);
      s_slow2 |= reg_bit(ex2.slot[s].sw_en && ex2.slot[s].sw_slow, ex2.slot[s].sw_addr);
      v_slow2 |= reg_pair(ex2.slot[s].vw_en, ex2.slot[s].vw_pair, ex2.slot[s].vw_addr);
      p_slow2 |= preg_bit(ex2.slot[s].pw_en && ex2.slot[s].pw_slow, ex2.slot[s].pw_addr);

      s_load |= reg_pair(
          ex1.slot[s].ld_en && !ex1.slot[s].ld_vec, ex1.slot[s].ld_pair, ex1.slot[s].ld_addr
      );
      s_load |= reg_pair(
          ex2.slot[s].ld_en && !ex2.slot[s].ld_vec, ex2.slot[s].ld_pair, ex2.slot[s].ld_addr
      );
      v_load |= reg_bit(ex1.slot[s].ld_en && ex1.slot[s].ld_vec, ex1.slot[s].ld_addr);
      v_load |= reg_bit(ex2.slot[s].ld_en && ex2.slot[s].ld_vec, ex2.slot[s].ld_addr);

      sticky_busy |= ex1.slot[s].sticky_w || ex2.slot[s].sticky_w;
    end
  end

  // --------------------------------------------------------------------------
  // Loads past EX2 still to write back
  // --------------------------------------------------------------------------
  // A load in EX4 writes back at this edge, so it is not pending. Its tag is
  // left out by entry, not by register, because a younger load of the same
  // register may wait in EX3 or the skid register behind it.
  logic [NUM_SREGS-1:0] s_tags;
  logic [NUM_VREGS-1:0] v_tags;

  always_comb begin
    s_tags = '0;
    v_tags = '0;
    for (int l = 0; l < 2; l++) begin
      for (int t = 0; t < LD_TAGS; t++) begin
        if (t != LD_TAG_EX4) begin
          s_tags |= reg_pair(
              ld_tags[l][t].valid && !ld_tags[l][t].vec, ld_tags[l][t].pair, ld_tags[l][t].rd
          );
          v_tags |= reg_bit(ld_tags[l][t].valid && ld_tags[l][t].vec, ld_tags[l][t].rd);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Interlock
  // --------------------------------------------------------------------------
  // A result written at commit must wait for every older load to the same
  // register, or the load would overwrite it. A younger load to that register
  // needs no wait: every load, control-register read and QPP readback passes
  // EX3 and writes back at EX4, a bundle leaves EX3 only when both of its
  // slots are done and the skid register hands bundles on in order, so loads
  // write back strictly in bundle order. A vector load that can keep lanes of
  // its destination reads it as a source, which the read check covers.
  logic [NUM_SREGS-1:0] s_pending;
  logic [NUM_VREGS-1:0] v_pending;

  assign s_pending = s_load | s_tags;
  assign v_pending = v_load | v_tags;

  assign hazard = de.valid && (
      |(de_s_read & (s_slow1 | s_pending)) ||
      |(de_v_read & (v_slow1 | v_pending)) ||
      |(de_p_read[NUM_PREGS-1:1] & p_slow1[NUM_PREGS-1:1]) ||
      |(de_s_write & s_pending) ||
      |(de_v_write & v_pending) ||
      |(de_v_kept & v_pending) ||
      (de_sticky_read && sticky_busy));

  // A slow result still in EX2 when this bundle reaches EX1 must retire first
  assign ex2_slow_hit = |(de_s_read & s_slow2) || |(de_v_read & v_slow2) ||
      |(de_p_read[NUM_PREGS-1:1] & p_slow2[NUM_PREGS-1:1]);

endmodule

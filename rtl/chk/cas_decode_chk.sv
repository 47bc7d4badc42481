// ============================================================================
// cas_decode_chk.sv : decode pipeline control assertions
// ============================================================================
module cas_decode_chk
  import cas_pkg::*;
  import cas_decode_pkg::*;
  import cas_vector_pkg::opcode;
  import cas_vector_pkg::VD_LSB;
  import cas_vector_pkg::VA_LSB;
  import cas_vector_pkg::VB_LSB;
  import cas_vector_pkg::F4_LSB;
  import cas_vector_pkg::F4_W;
  import cas_vector_pkg::PRED_LSB;
(
    input logic                                clk,
    input logic                                rst_in,
    input logic                                fb_valid,
    input logic                                fb_ready,
    input logic                                hazard,
    input logic                                flush,
    input logic                                ex1_adv,
    input logic                                ex2_commit,
    input logic                                ls_hold,
    input logic                                ls_stall,
    input ld_tag_t   [       1:0][LD_TAGS-1:0] ld_tags,
    input ls_ex2_t   [       1:0]              ls_ex2,
    /* verilator lint_off UNUSEDSIGNAL */
    input bundle_t                             ex1,
    input bundle_t                             ex2,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input trap_req_t                           trap_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [ADDR_W-1:0]              arch_pc,
    /* verilator lint_off UNUSEDSIGNAL */
    input trap_sts_t                           trap_sts,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                step_mode,
    input logic                                running,
    input logic                                waiting,
    input logic                                dbg_req,
    input logic                                dbg_we,
    input logic      [       2:0]              dbg_class,
    input logic      [       4:0]              dbg_index,
    input logic                                dbg_access,
    input logic      [ LANES-1:0]              v0_pred,
    /* verilator lint_off UNUSEDSIGNAL */
    input sw_port_t  [SW_PORTS-1:0]            s_write,
    input vw_port_t  [VW_PORTS-1:0]            v_write
    /* verilator lint_on UNUSEDSIGNAL */
);

  // --------------------------------------------------------------------------
  // Reset gate
  // --------------------------------------------------------------------------
  logic rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (),
      .rst   (rst)
  );

  // --------------------------------------------------------------------------
  // Derived terms
  // --------------------------------------------------------------------------
  logic [NUM_SREGS-1:0] ex1_s_read;
  logic [NUM_VREGS-1:0] ex1_v_read;
  logic [NUM_SREGS-1:0] ex2_s_slow;
  logic [NUM_VREGS-1:0] ex2_v_write;
  logic [NUM_SREGS-1:0] ex2_s_write;
  logic [NUM_SREGS-1:0] tag_s;
  logic [NUM_VREGS-1:0] tag_v;
  logic                 ex2_fault;

  always_comb begin
    ex1_s_read  = '0;
    ex1_v_read  = '0;
    ex2_s_slow  = '0;
    ex2_v_write = '0;
    ex2_s_write = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < SR_PORTS; p++) begin
        if (ex1.slot[s].sr_en[p]) ex1_s_read[ex1.slot[s].sr_addr[p]] = 1'b1;
      end
      for (int p = 0; p < VR_PORTS; p++) begin
        if (ex1.slot[s].vr_en[p]) ex1_v_read[ex1.slot[s].vr_addr[p]] = 1'b1;
      end
      if (ex2.slot[s].sw_en && ex2.slot[s].sw_slow) ex2_s_slow[ex2.slot[s].sw_addr] = 1'b1;
      if (ex2.slot[s].sw_en) ex2_s_write[ex2.slot[s].sw_addr] = 1'b1;
      if (ex2.slot[s].vw_en) begin
        ex2_v_write[ex2.slot[s].vw_addr] = 1'b1;
        if (ex2.slot[s].vw_pair) ex2_v_write[ex2.slot[s].vw_addr|5'd1] = 1'b1;
      end
    end

    tag_s = '0;
    tag_v = '0;
    for (int l = 0; l < 2; l++) begin
      for (int t = 0; t < LD_TAGS; t++) begin
        if (ld_tags[l][t].valid && ld_tags[l][t].vec) tag_v[ld_tags[l][t].rd] = 1'b1;
        if (ld_tags[l][t].valid && !ld_tags[l][t].vec) begin
          tag_s[ld_tags[l][t].rd] = 1'b1;
          if (ld_tags[l][t].pair) tag_s[ld_tags[l][t].rd|5'd1] = 1'b1;
        end
      end
    end

    ex2_fault = ex2.fetch_fault || ex2.fetch_error || ex2.illegal || ex2.privileged ||
        (ex2.slot[SLOT_LS0].present && ls_ex2[0].fault) ||
        (ex2.slot[SLOT_LS1].present && ls_ex2[1].fault);
  end

  // --------------------------------------------------------------------------
  // Issue and operands
  // --------------------------------------------------------------------------
  a_no_issue_on_hazard :
  assert property (@(posedge clk) disable iff (rst) fb_valid && fb_ready |-> !hazard)
  else $error("bundle issued with an open hazard");

  a_no_advance_on_load :
  assert property (@(posedge clk) disable iff (rst)
      ex1_adv |-> !(|(ex1_s_read & tag_s)) && !(|(ex1_v_read & tag_v)))
  else $error("EX1 advanced while a source still waits for a load");

  a_no_advance_on_slow :
  assert property (@(posedge clk) disable iff (rst)
      ex1_adv && ex2.valid |-> !(|(ex1_s_read & ex2_s_slow)) && !(|(ex1_v_read & ex2_v_write)))
  else $error("EX1 advanced past a result that EX2 has not retired");

  // A result written at commit never goes ahead of an older load of the same register. Only a
  // younger load issues behind one, because loads write back in bundle order.
  a_commit_after_older_loads :
  assert property (@(posedge clk) disable iff (rst)
      ex2_commit |-> !(|(ex2_s_write & tag_s)) && !(|(ex2_v_write & tag_v)))
  else $error("bundle at %h commits a register that an older load has still to write", ex2.pc);

  a_advance_has_bundle :
  assert property (@(posedge clk) disable iff (rst) ex1_adv |-> ex1.valid)
  else $error("ex1_adv without a bundle in EX1");

  // --------------------------------------------------------------------------
  // Commit
  // --------------------------------------------------------------------------
  a_no_faulting_commit :
  assert property (@(posedge clk) disable iff (rst) ex2_commit |-> ex2.valid && !ex2_fault)
  else $error("bundle at %h committed with a fault", ex2.pc);

  a_fault_trap_not_commit :
  assert property (@(posedge clk) disable iff (rst) trap_req.trap && trap_req.fault |-> !ex2_commit)
  else $error("fault trap in a commit cycle");

  a_commit_once :
  assert property (@(posedge clk) disable iff (rst) ex2_commit && !ex1_adv |=> !ex2.valid)
  else $error("bundle left in EX2 after its commit");

  a_ex2_on_path :
  assert property (@(posedge clk) disable iff (rst) ex2.valid |-> ex2.pc == arch_pc)
  else $error("EX2 holds %h, architectural pc %h", ex2.pc, arch_pc);

  // --------------------------------------------------------------------------
  // Flush and hold
  // --------------------------------------------------------------------------
  a_flush_clears :
  assert property (@(posedge clk) disable iff (rst) flush |=> !ex1.valid && !ex2.valid)
  else $error("EX1 or EX2 valid after a flush");

  a_hold_freezes_ex2 :
  assert property (@(posedge clk) disable iff (rst)
      ex2.valid && (ls_hold || ls_stall) && !flush |=> $stable(
      ex2
  ))
  else $error("EX2 changed while held");

  // --------------------------------------------------------------------------
  // Interrupt entry and wait
  // --------------------------------------------------------------------------
  logic entry;

  assign entry = trap_req.trap && trap_req.intr;

  a_entry_state :
  assert property (@(posedge clk) disable iff (rst)
      entry |-> trap_sts.ie && trap_sts.irq_valid && !step_mode && (running || waiting))
  else $error("interrupt entry outside a running, interruptible state");

  a_entry_apart :
  assert property (@(posedge clk) disable iff (rst) entry |=> !entry)
  else $error("interrupt entries in consecutive cycles");

  a_entry_replaces :
  assert property (@(posedge clk) disable iff (rst)
      entry |-> flush && !ex2_commit && !trap_req.fault && !trap_req.rett)
  else $error("interrupt entry did not replace the bundle in EX2");

  a_wait_empty :
  assert property (@(posedge clk) disable iff (rst) waiting |-> !ex1.valid && !ex2.valid)
  else $error("bundle in EX1 or EX2 during a wait for interrupt");

  a_hold_freezes_ex1 :
  assert property (@(posedge clk) disable iff (rst) ex1.valid && !ex1_adv && !flush |=> $stable(
      ex1
  ))
  else $error("EX1 changed while held");

  // --------------------------------------------------------------------------
  // Debug register access
  // --------------------------------------------------------------------------
  logic dbg_vector_write;

  assign dbg_vector_write = dbg_access && dbg_req && dbg_we && dbg_class == DBG_REG_VECTOR;

  a_debug_select_held :
  assert property (@(posedge clk) disable iff (rst) dbg_vector_write |-> $stable(
      dbg_index
  ) && $past(
      dbg_access
  ))
  else $error("debug vector write without a select held from the cycle before");

  // --------------------------------------------------------------------------
  // VVACS
  // --------------------------------------------------------------------------
  // VVACS reads va, va + 4 and the scalar vb and writes the pair vd, vd + 1 and
  // r16 + f4, all named by its record, and it is the only V0 syllable that
  // writes a scalar and a vector register together.
  localparam int VACS_DECISIONS = 2 * LANES;
  localparam int REG_FIELD_W = 5;
  localparam int PRED_FIELD_W = 3;

  logic                    ex1_vacs;
  logic                    ex2_vacs;
  logic [ REG_FIELD_W-1:0] ex1_vd;
  logic [ REG_FIELD_W-1:0] ex1_va;
  logic [ REG_FIELD_W-1:0] ex1_vb;
  logic [        F4_W-1:0] ex1_f4;
  logic [PRED_FIELD_W-1:0] ex1_group;
  logic                    v0_pair_and_scalar;

  always_comb begin
    ex1_vacs = ex1.valid && ex1.slot[SLOT_V0].present && opcode(ex1.slot[SLOT_V0].op) == V0_VACS;
    ex2_vacs = ex2.valid && ex2.slot[SLOT_V0].present && opcode(ex2.slot[SLOT_V0].op) == V0_VACS;
    ex1_vd = ex1.slot[SLOT_V0].op[VD_LSB+:REG_FIELD_W];
    ex1_va = ex1.slot[SLOT_V0].op[VA_LSB+:REG_FIELD_W];
    ex1_vb = ex1.slot[SLOT_V0].op[VB_LSB+:REG_FIELD_W];
    ex1_f4 = ex1.slot[SLOT_V0].op[F4_LSB+:F4_W];
    ex1_group = ex1.slot[SLOT_V0].op[PRED_LSB+:PRED_FIELD_W];
    v0_pair_and_scalar = s_write[SW_V0].we && (v_write[VW_V0].we || v_write[VW_V0_HI].we);
  end

  a_vacs_legal_form :
  assert property (@(posedge clk) disable iff (rst)
      ex1_vacs |-> !ex1_vd[0] && ex1_va < 5'(VACS_VA_LIMIT) && !ex1_group[VACS_PRED_MBZ])
  else $error("illegal VVACS form at %h reached EX1", ex1.pc);

  a_vacs_sources :
  assert property (@(posedge clk) disable iff (rst)
      ex1_vacs |-> ex1.slot[SLOT_V0].vr_en == 4'b0011 &&
      ex1.slot[SLOT_V0].vr_addr[0] == ex1_va &&
      ex1.slot[SLOT_V0].vr_addr[1] == ex1_va + 5'(VACS_UPPER_OFFSET) &&
      ex1.slot[SLOT_V0].sr_en[0] && ex1.slot[SLOT_V0].sr_addr[0] == ex1_vb &&
      ex1.slot[SLOT_V0].pr_en == '0)
  else $error("VVACS at %h without its three register sources", ex1.pc);

  a_vacs_destinations :
  assert property (@(posedge clk) disable iff (rst)
      ex1_vacs |-> ex1.slot[SLOT_V0].vw_en && ex1.slot[SLOT_V0].vw_pair &&
      ex1.slot[SLOT_V0].vw_addr == ex1_vd && ex1.slot[SLOT_V0].sw_en &&
      ex1.slot[SLOT_V0].sw_slow && ex1.slot[SLOT_V0].sw_addr == {1'b1, ex1_f4} &&
      !ex1.slot[SLOT_V0].pw_en)
  else $error("VVACS at %h without its three destinations", ex1.pc);

  a_vacs_write_at_commit :
  assert property (@(posedge clk) disable iff (rst)
      ex2_vacs && !ex2_commit && !dbg_access |->
      !s_write[SW_V0].we && !v_write[VW_V0].we && !v_write[VW_V0_HI].we)
  else $error("VVACS at %h wrote a register without committing", ex2.pc);

  a_vacs_commit_writes :
  assert property (@(posedge clk) disable iff (rst)
      ex2_vacs && ex2_commit |->
      s_write[SW_V0].we && s_write[SW_V0].addr == ex2.slot[SLOT_V0].sw_addr &&
      v_write[VW_V0].we && v_write[VW_V0].addr == ex2.slot[SLOT_V0].vw_addr &&
      v_write[VW_V0_HI].we && v_write[VW_V0_HI].addr == (ex2.slot[SLOT_V0].vw_addr | 5'd1))
  else $error("VVACS at %h committed without all three writes", ex2.pc);

  a_vacs_decision_upper_zero :
  assert property (@(posedge clk) disable iff (rst)
      ex2_vacs && ex2_commit |-> s_write[SW_V0].data[XLEN-1:VACS_DECISIONS] == '0)
  else $error("VVACS at %h wrote a decision word with a nonzero upper half", ex2.pc);

  a_vacs_only_pair_and_scalar :
  assert property (@(posedge clk) disable iff (rst) v0_pair_and_scalar |-> ex2_vacs && ex2_commit)
  else $error("V0 wrote a scalar and a vector register outside a committed VVACS");

  // --------------------------------------------------------------------------
  // VFFT4
  // --------------------------------------------------------------------------
  // VFFT4 reads x0 to x3 on the four V0 ports and the predicate, and writes the pair vd, vd + 1.
  // Its disabled lanes come from the keep reads, so it is neither a merge op nor a reader of vd.
  localparam int FFT4_PORT_X0 = 0;
  localparam int FFT4_PORT_X2 = 1;
  localparam int FFT4_PORT_X1 = 2;
  localparam int FFT4_PORT_X3 = 3;

  logic ex1_fft4;
  logic ex2_fft4;

  always_comb begin
    ex1_fft4 = ex1.valid && ex1.slot[SLOT_V0].present && opcode(ex1.slot[SLOT_V0].op) == V0_FFT4;
    ex2_fft4 = ex2.valid && ex2.slot[SLOT_V0].present && opcode(ex2.slot[SLOT_V0].op) == V0_FFT4;
  end

  a_fft4_legal_form :
  assert property (@(posedge clk) disable iff (rst)
      ex1_fft4 |-> !ex1_vd[0] && !ex1_va[0] && !ex1_vb[0])
  else $error("VFFT4 at %h with an odd register reached EX1", ex1.pc);

  a_fft4_sources :
  assert property (@(posedge clk) disable iff (rst)
      ex1_fft4 |-> ex1.slot[SLOT_V0].vr_en == '1 &&
      ex1.slot[SLOT_V0].vr_addr[FFT4_PORT_X0] == ex1_va &&
      ex1.slot[SLOT_V0].vr_addr[FFT4_PORT_X1] == (ex1_va | 5'd1) &&
      ex1.slot[SLOT_V0].vr_addr[FFT4_PORT_X2] == ex1_vb &&
      ex1.slot[SLOT_V0].vr_addr[FFT4_PORT_X3] == (ex1_vb | 5'd1) &&
      ex1.slot[SLOT_V0].pr_en[0] && ex1.slot[SLOT_V0].pr_addr[0] == ex1_group &&
      ex1.slot[SLOT_V0].sr_en == '0)
  else $error("VFFT4 at %h without its four vector sources and its predicate", ex1.pc);

  a_fft4_destinations :
  assert property (@(posedge clk) disable iff (rst)
      ex1_fft4 |-> ex1.slot[SLOT_V0].vw_en && ex1.slot[SLOT_V0].vw_pair &&
      ex1.slot[SLOT_V0].vw_addr == ex1_vd && ex1.slot[SLOT_V0].keep_pair &&
      !ex1.slot[SLOT_V0].vd_merge && !ex1.slot[SLOT_V0].sw_en && !ex1.slot[SLOT_V0].pw_en)
  else $error("VFFT4 at %h without its destination pair", ex1.pc);

  a_fft4_sticky_writer :
  assert property (@(posedge clk) disable iff (rst)
      ex1_fft4 |-> ex1.slot[SLOT_V0].sticky_w && !ex1.slot[SLOT_V0].sticky_r)
  else $error("VFFT4 at %h is not marked as a sticky writer", ex1.pc);

  a_keep_pair_only_fft4 :
  assert property (@(posedge clk) disable iff (rst)
      ex1.valid && ex1.slot[SLOT_V0].keep_pair |-> ex1_fft4)
  else $error("keep of a destination pair outside VFFT4 at %h", ex1.pc);

  a_keep_pair_not_v1 :
  assert property (@(posedge clk) disable iff (rst) ex1.valid |-> !ex1.slot[SLOT_V1].keep_pair)
  else $error("keep of a destination pair in V1 at %h", ex1.pc);

  a_fft4_commit_writes :
  assert property (@(posedge clk) disable iff (rst)
      ex2_fft4 && ex2_commit |->
      v_write[VW_V0].we && v_write[VW_V0].addr == ex2.slot[SLOT_V0].vw_addr &&
      v_write[VW_V0_HI].we && v_write[VW_V0_HI].addr == (ex2.slot[SLOT_V0].vw_addr | 5'd1) &&
      !s_write[SW_V0].we)
  else $error("VFFT4 at %h committed without both writes of its pair", ex2.pc);

  a_fft4_write_at_commit :
  assert property (@(posedge clk) disable iff (rst)
      ex2_fft4 && !ex2_commit && !dbg_access |-> !v_write[VW_V0].we && !v_write[VW_V0_HI].we)
  else $error("VFFT4 at %h wrote a register without committing", ex2.pc);

  // --------------------------------------------------------------------------
  // QPP syllables
  // --------------------------------------------------------------------------
  // A bundle in EX1 passed the bundle rules, so a gather or scatter there has no other access
  // beside it and the two load-store slots never name one engine.
  localparam int LS_OPCODE_LSB = 22;
  localparam int LS_OPCODE_W = 6;

  logic [1:0] ex1_ls_memory;
  logic [1:0] ex1_ls_qpp;
  logic [1:0] ex1_ls_access;
  logic [1:0] ex1_ls_getb;
  logic [1:0] ex1_ls_engine;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      logic [LS_OPCODE_W-1:0] ls_opcode;
      ls_opcode = ex1.slot[SLOT_LS0+l].op[LS_OPCODE_LSB+:LS_OPCODE_W];
      ex1_ls_memory[l] = ex1.valid && ex1.slot[SLOT_LS0+l].present &&
          ls_opcode inside {LS_LB, LS_LBU, LS_LH, LS_LHU, LS_LW, LS_LD, LS_VLD, LS_SB, LS_SH,
                            LS_SW, LS_SD, LS_VST};
      ex1_ls_qpp[l] = ex1.valid && ex1.slot[SLOT_LS0+l].present &&
          ls_opcode inside {[LS_VLDQ : LS_QGETH]};
      ex1_ls_access[l] = ex1_ls_qpp[l] && ls_opcode inside {LS_VLDQ, LS_VSTQ};
      ex1_ls_getb[l] = ex1_ls_qpp[l] && ls_opcode == LS_QGETB;
      ex1_ls_engine[l] = ex1.slot[SLOT_LS0+l].op[QPP_ENGINE_BIT];
    end
  end

  a_qpp_access_alone :
  assert property (@(posedge clk) disable iff (rst)
      ex1_ls_access[0] || ex1_ls_access[1] |->
      !(ex1_ls_memory[0] || ex1_ls_memory[1]) && !(ex1_ls_access[0] && ex1_ls_access[1]))
  else $error("bundle at %h issued a gather or scatter beside another access", ex1.pc);

  a_qpp_engines_differ :
  assert property (@(posedge clk) disable iff (rst)
      ex1_ls_qpp[0] && ex1_ls_qpp[1] |-> ex1_ls_engine[0] != ex1_ls_engine[1])
  else $error("bundle at %h issued two QPP syllables of one engine", ex1.pc);

  a_qpp_no_base_write :
  assert property (@(posedge clk) disable iff (rst)
      ex1_ls_qpp[0] || ex1_ls_qpp[1] |->
      !(ex1_ls_qpp[0] && ex1.slot[SLOT_LS0].sw_en) && !(ex1_ls_qpp[1] && ex1.slot[SLOT_LS1].sw_en))
  else $error("QPP syllable at %h writes a base register", ex1.pc);

  a_qpp_getb_pair :
  assert property (@(posedge clk) disable iff (rst)
      ex1_ls_getb[0] || ex1_ls_getb[1] |->
      !(ex1_ls_getb[0] && !(ex1.slot[SLOT_LS0].ld_en && ex1.slot[SLOT_LS0].ld_pair &&
                            !ex1.slot[SLOT_LS0].ld_vec && !ex1.slot[SLOT_LS0].ld_addr[0])) &&
      !(ex1_ls_getb[1] && !(ex1.slot[SLOT_LS1].ld_en && ex1.slot[SLOT_LS1].ld_pair &&
                            !ex1.slot[SLOT_LS1].ld_vec && !ex1.slot[SLOT_LS1].ld_addr[0])))
  else $error("QGETB at %h without an even scalar pair destination", ex1.pc);

  // --------------------------------------------------------------------------
  // VEXTR in V0
  // --------------------------------------------------------------------------
  // VEXTR reads va alone and writes one scalar, rd in the vd field, through the V0 port.
  logic ex1_extr;
  logic ex2_extr;

  always_comb begin
    ex1_extr = ex1.valid && ex1.slot[SLOT_V0].present && opcode(ex1.slot[SLOT_V0].op) == V0_EXTR;
    ex2_extr = ex2.valid && ex2.slot[SLOT_V0].present && opcode(ex2.slot[SLOT_V0].op) == V0_EXTR;
  end

  a_extr_record :
  assert property (@(posedge clk) disable iff (rst)
      ex1_extr |-> ex1.slot[SLOT_V0].sw_en && ex1.slot[SLOT_V0].sw_slow &&
      ex1.slot[SLOT_V0].sw_addr == ex1_vd && !ex1.slot[SLOT_V0].vw_en &&
      !ex1.slot[SLOT_V0].pw_en && ex1.slot[SLOT_V0].vr_en == 4'b0001 &&
      !ex1_f4[F4_W-1])
  else $error("VEXTR in V0 at %h without its one scalar destination", ex1.pc);

  a_extr_one_scalar :
  assert property (@(posedge clk) disable iff (rst)
      ex2_extr && !dbg_access |->
      !v_write[VW_V0].we && !v_write[VW_V0_HI].we &&
      (!s_write[SW_V0].we || (ex2_commit && s_write[SW_V0].addr == ex2.slot[SLOT_V0].sw_addr)))
  else $error("VEXTR in V0 at %h wrote more than its scalar destination", ex2.pc);

  // --------------------------------------------------------------------------
  // VEXTR in V0, selected lane
  // --------------------------------------------------------------------------
  // The lane named by f4 is enabled when both the predicate named by the pred
  // field and the tail mask of the bundle have it set. The bit is taken as the
  // syllable leaves EX1, after the bypass, and judged at commit.
  localparam int LANE_FIELD_W = 3;

  logic [LANE_FIELD_W-1:0] ex1_extr_lane;
  logic                    ex1_extr_enabled;
  logic                    extr_enabled_q;

  assign ex1_extr_lane    = ex1_f4[LANE_FIELD_W-1:0];
  assign ex1_extr_enabled = v0_pred[ex1_extr_lane] && ex1.tail[ex1_extr_lane];

  always_ff @(posedge clk) begin
    if (ex1_adv) begin
      extr_enabled_q <= ex1_extr_enabled;
    end
  end

  a_extr_reads_pred :
  assert property (@(posedge clk) disable iff (rst)
      ex1_extr |-> ex1.slot[SLOT_V0].pr_en[0] && ex1.slot[SLOT_V0].pr_addr[0] == ex1_group)
  else $error("VEXTR in V0 at %h does not read the predicate of its pred field", ex1.pc);

  a_extr_lane_off :
  assert property (@(posedge clk) disable iff (rst)
      ex2_extr && ex2_commit && !extr_enabled_q |-> !s_write[SW_V0].we)
  else $error("VEXTR in V0 at %h wrote its scalar from a disabled lane", ex2.pc);

  a_extr_lane_on :
  assert property (@(posedge clk) disable iff (rst)
      ex2_extr && ex2_commit && extr_enabled_q |->
      s_write[SW_V0].we && s_write[SW_V0].addr == ex2.slot[SLOT_V0].op[VD_LSB+:REG_FIELD_W])
  else $error("VEXTR in V0 at %h did not write its scalar from an enabled lane", ex2.pc);

  c_extr_lane_off :
  cover property (@(posedge clk) disable iff (rst) ex2_extr && ex2_commit && !extr_enabled_q);

  c_extr_lane_on :
  cover property (@(posedge clk) disable iff (rst) ex2_extr && ex2_commit && extr_enabled_q);

endmodule

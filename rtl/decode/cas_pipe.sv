// ============================================================================
// cas_pipe.sv : decode interlock, EX1 and EX2 pipeline, commit
// ============================================================================
module cas_pipe
  import cas_pkg::*;
  import cas_decode_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst,
    input  logic                                                 fb_valid,
    output logic                                                 fb_ready,
    input  bundle_t                                              de,
    output logic                                                 de_issue,
    output bundle_t                                              ex1_q,
    output bundle_t                                              ex2_q,
    input  logic         [   SLOTS-1:0][SR_PORTS-1:0][ XLEN-1:0] s_opnd,
    input  logic         [   SLOTS-1:0][VR_PORTS-1:0][ VLEN-1:0] v_opnd,
    input  logic         [   SLOTS-1:0][PR_PORTS-1:0][LANES-1:0] p_opnd,
    input  logic         [         1:0][    VLEN-1:0]            v0_kept,
    output sw_port_t     [         2:0]                          s_ex2,
    output pw_port_t                                             p_ex2,
    output sw_port_t     [SW_PORTS-1:0]                          s_write,
    output vw_port_t     [VW_PORTS-1:0]                          v_write,
    output pw_port_t     [PW_PORTS-1:0]                          p_write,
    output logic                                                 redirect,
    output logic         [        31:0]                          redirect_pc,
    output logic                                                 redirect_halt,
    output loop_commit_t                                         loop_commit,
    input  loop_eval_t                                           loop_eval,
    input  logic                                                 loop_sync,
    output loop_count_t                                          loop_count,
    output s_issue_t                                             s_issue,
    input  s_result_t                                            s_result,
    output v_issue_t                                             v0_issue,
    input  v_result_t                                            v0_result,
    output v_issue_t                                             v1_issue,
    // V1 writes one vector, so its vd1 result is never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  v_result_t                                            v1_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output ls_issue_t    [         1:0]                          ls_issue,
    input  ls_ex2_t      [         1:0]                          ls_ex2,
    input  logic                                                 ls_hold,
    input  logic                                                 ls_stall,
    input  logic                                                 ls_sync,
    input  data_error_t                                          ls_error,
    input  ld_tag_t      [         1:0][ LD_TAGS-1:0]            ld_tags,
    input  ls_wb_t       [         1:0]                          ls_wb,
    output logic                                                 ex1_adv,
    output logic                                                 ex2_commit,
    output logic                                                 flush,
    output trap_req_t                                            trap_req,
    input  trap_sts_t                                            trap_sts,
    input  run_ctl_t                                             run_ctl,
    output logic                                                 halted,
    output halt_cause_e                                          halt_cause,
    output logic         [        31:0]                          halt_pc,
    input  dbg_reg_req_t                                         dbg_reg,
    output logic                                                 dbg_access,
    input  logic         [    XLEN-1:0]                          dbg_s_rdata,
    input  logic         [    VLEN-1:0]                          dbg_v_rdata,
    input  logic         [   LANES-1:0]                          dbg_p_rdata,
    output logic                                                 dbg_qpp_we,
    output logic         [         4:0]                          dbg_qpp_idx,
    output logic         [        31:0]                          dbg_qpp_wdata,
    input  logic         [        31:0]                          dbg_qpp_rdata,
    output logic         [        31:0]                          dbg_rdata,
    output trace_t                                               trace
);

  // ==========================================================================
  // Interlock and issue
  // ==========================================================================
  logic hazard;
  logic ex2_slow_hit;
  logic ex1_wait_q;
  logic running;
  logic waiting;
  logic stopped;
  logic halted_int;

  cas_scoreboard u_scoreboard (
      .de          (de),
      .ex1         (ex1_q),
      .ex2         (ex2_q),
      .ld_tags     (ld_tags),
      .hazard      (hazard),
      .ex2_slow_hit(ex2_slow_hit)
  );

  assign ex1_adv  = ex1_q.valid && !ex1_wait_q && !ls_stall && !(ex2_q.valid && ls_hold);
  assign fb_ready = running && !hazard && (!ex1_q.valid || ex1_adv);
  assign de_issue = fb_valid && fb_ready && !flush;

  // ==========================================================================
  // EX1
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst) begin
      ex1_q      <= '0;
      ex1_wait_q <= 1'b0;
    end else begin
      if (flush) begin
        ex1_q <= '0;
      end else if (de_issue) begin
        ex1_q <= de;
      end else if (ex1_adv) begin
        ex1_q <= '0;
      end

      if (flush || ex2_commit) begin
        ex1_wait_q <= 1'b0;
      end
      if (de_issue && !ex1_q.valid && ex2_q.valid && ex2_slow_hit && !ex2_commit) begin
        ex1_wait_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // EX2 results for the bypass
  // --------------------------------------------------------------------------
  always_comb begin
    s_ex2[0].we   = ex2_q.slot[SLOT_S].sw_en && !ex2_q.slot[SLOT_S].sw_slow;
    s_ex2[0].addr = ex2_q.slot[SLOT_S].sw_addr;
    s_ex2[0].data = s_result.data;
    for (int l = 0; l < 2; l++) begin
      s_ex2[1+l].we   = ex2_q.slot[SLOT_LS0+l].sw_en;
      s_ex2[1+l].addr = ex2_q.slot[SLOT_LS0+l].sw_addr;
      s_ex2[1+l].data = ls_ex2[l].ptr;
    end
    p_ex2.we   = ex2_q.slot[SLOT_S].pw_en && (ex2_q.slot[SLOT_S].pw_addr != '0);
    p_ex2.addr = ex2_q.slot[SLOT_S].pw_addr;
    p_ex2.data = s_result.pdata;
  end

  // --------------------------------------------------------------------------
  // Issue to the slots
  // --------------------------------------------------------------------------
  logic [    XLEN-1:0] cycle_q;
  logic [STICKY_W-1:0] sticky_q;
  logic [   LANES-1:0] v1_mask;

  always_comb begin
    s_issue = '0;
    s_issue.valid = ex1_q.slot[SLOT_S].present;
    s_issue.op = ex1_q.slot[SLOT_S].op;
    s_issue.pc = ex1_q.pc;
    s_issue.fallthrough = ex1_q.fallthrough;
    s_issue.rs1 = s_opnd[SLOT_S][0];
    s_issue.rs2 = s_opnd[SLOT_S][1];
    s_issue.pa = p_opnd[SLOT_S][0];
    s_issue.pb = p_opnd[SLOT_S][1];
    s_issue.csr         = (ex1_q.slot[SLOT_S].op[11:0] == CSR_CYCLE) ? cycle_q :
        {{(XLEN - STICKY_W) {1'b0}}, sticky_q};
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic v_issue_t vector_issue(
      input slot_dec_t slot, input logic [VR_PORTS-1:0][VLEN-1:0] v, input logic [XLEN-1:0] rs,
      input logic [LANES-1:0] p, input logic [LANES-1:0] tail);
    logic [5:0] opcode;
    opcode             = slot.op[27:22];
    vector_issue       = '0;
    vector_issue.valid = slot.present;
    vector_issue.op    = slot.op;
    vector_issue.va    = v[0];
    vector_issue.vb    = v[1];
    vector_issue.vd    = v[2];
    vector_issue.vd1   = v[3];
    vector_issue.rs    = rs;
    vector_issue.tail  = tail;
    if (opcode == V_SEL) begin
      vector_issue.mask = p;
    end else if (!slot.pr_en[0]) begin
      vector_issue.mask = tail;
    end else begin
      vector_issue.mask = p & tail;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    v0_issue = vector_issue(ex1_q.slot[SLOT_V0], v_opnd[SLOT_V0], s_opnd[SLOT_V0][0],
                            p_opnd[SLOT_V0][0], ex1_q.tail);
    v1_issue = vector_issue(ex1_q.slot[SLOT_V1], v_opnd[SLOT_V1], s_opnd[SLOT_V1][0],
                            p_opnd[SLOT_V1][0], ex1_q.tail);
    v1_issue.vd1 = '0;
    v1_mask = v1_issue.mask;
  end

  // Load-store operands sit in read-port order: base, descriptor, index, data. A QPP syllable
  // has rs1 and rs2 on the first two ports and its vector on the vector port.
  always_comb begin
    logic                 [5:0] opcode;
    amode_e                     amode;
    logic                       is_vec;
    logic                       is_qpp;
    logic                       uses_desc;
    logic                       uses_index;
    for (int l = 0; l < 2; l++) begin
      opcode = ex1_q.slot[SLOT_LS0+l].op[27:22];
      amode = amode_e'(ex1_q.slot[SLOT_LS0+l].op[11:10]);
      is_qpp = cas_lsu_pkg::is_qpp(opcode);
      is_vec = cas_lsu_pkg::ls_kind(opcode).vec;
      uses_desc = (amode == AM_CIRC) || is_qpp;
      uses_index        = !is_qpp && ((amode == AM_REG) || (amode == AM_BREV) ||
          ((amode == AM_CIRC) && !ex1_q.slot[SLOT_LS0+l].op[4]));
      ls_issue[l] = '0;
      ls_issue[l].valid = ex1_q.slot[SLOT_LS0+l].present;
      ls_issue[l].op = ex1_q.slot[SLOT_LS0+l].op;
      ls_issue[l].base = s_opnd[SLOT_LS0+l][0];
      ls_issue[l].vdata = v_opnd[SLOT_LS0+l][0];
      ls_issue[l].mask = is_vec ? (p_opnd[SLOT_LS0+l][0] & ex1_q.tail) : '1;
      if (uses_desc) ls_issue[l].desc = s_opnd[SLOT_LS0+l][1];
      if (uses_index) ls_issue[l].inc = s_opnd[SLOT_LS0+l][uses_desc?2 : 1];
      // SD reads rt and rt+1, so it never has a descriptor or an index
      if (opcode[3] && !is_vec) begin
        ls_issue[l].sdata[31:0] = s_opnd[SLOT_LS0+l][(uses_desc||uses_index)?2 : 1];
      end
      if (opcode == LS_SD) ls_issue[l].sdata[63:32] = s_opnd[SLOT_LS0+l][2];
    end
  end

  // --------------------------------------------------------------------------
  // Register count of a loop setup, final after the bypass
  // --------------------------------------------------------------------------
  // Fetch takes the count at the edge that moves the LOOPR to EX2. The count leaves the bypass
  // unregistered, which keeps the path as deep as the scalar ALU's, so that fetch needs to guess
  // only two body bundles.
  always_comb begin
    loop_count.valid = ex1_adv && ex1_q.slot[SLOT_S].present &&
        (ex1_q.slot[SLOT_S].op[27:22] == S_LOOPR);
    loop_count.loop = ex1_q.slot[SLOT_S].op[21];
    loop_count.count = s_opnd[SLOT_S][0];
  end

  // ==========================================================================
  // EX2
  // ==========================================================================
  logic ex2_v0_lane_q;
  logic ex2_v1_lane_q;

  // --------------------------------------------------------------------------
  // Lanes kept by element-wise vector ops
  // --------------------------------------------------------------------------
  localparam int VSLOTS = 2;
  localparam int LANE_W = VLEN / LANES;

  logic [VSLOTS-1:0]            keep_hit;
  logic [VSLOTS-1:0][ VLEN-1:0] keep_data;
  logic [VSLOTS-1:0][LANES-1:0] ex1_mask;
  logic [VSLOTS-1:0]            keep_valid_q;
  logic [VSLOTS-1:0][ VLEN-1:0] keep_data_q;
  logic [VSLOTS-1:0][LANES-1:0] keep_mask_q;

  assign ex1_mask[0] = v0_issue.mask;
  assign ex1_mask[1] = v1_mask;

  // The register file write of this edge that the op in EX1 has not seen. A merge op writes the
  // register it reads on port 2, so the destination names it for both kinds of op.
  always_comb begin
    for (int k = 0; k < VSLOTS; k++) begin
      keep_hit[k]  = 1'b0;
      keep_data[k] = '0;
      for (int w = 0; w < VW_PORTS; w++) begin
        if (v_write[w].we && v_write[w].addr == ex1_q.slot[SLOT_V0+k].vw_addr) begin
          keep_hit[k]  = 1'b1;
          keep_data[k] = v_write[w].data;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      keep_valid_q <= '0;
    end else if (ex1_adv) begin
      for (int k = 0; k < VSLOTS; k++) begin
        keep_valid_q[k] <= keep_hit[k] && ex1_q.slot[SLOT_V0+k].vd_merge;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ex1_adv) begin
      keep_data_q <= keep_data;
      keep_mask_q <= ex1_mask;
    end
  end

  // --------------------------------------------------------------------------
  // Destination pair kept by VFFT4
  // --------------------------------------------------------------------------
  // The keep reads and the write of the edge are registered apart and chosen in EX2 from flops,
  // to keep a select off the path from the slot results into the keep registers.
  logic [VLEN-1:0]           keep_hi_data;
  logic                      keep_hi_hit;
  logic                      keep_pair_q;
  logic [     1:0]           keep_pair_hit_q;
  logic [VLEN-1:0]           keep_hi_data_q;
  logic [     1:0][VLEN-1:0] keep_read_q;
  logic                      v0_keep;
  logic [VLEN-1:0]           v0_kept_lo;
  logic [VLEN-1:0]           v0_kept_hi;

  always_comb begin
    keep_hi_hit  = 1'b0;
    keep_hi_data = '0;
    for (int w = 0; w < VW_PORTS; w++) begin
      if (v_write[w].we && v_write[w].addr == (ex1_q.slot[SLOT_V0].vw_addr | 5'd1)) begin
        keep_hi_hit  = 1'b1;
        keep_hi_data = v_write[w].data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      keep_pair_q <= 1'b0;
    end else if (ex1_adv) begin
      keep_pair_q <= ex1_q.slot[SLOT_V0].keep_pair;
    end
  end

  always_ff @(posedge clk) begin
    if (ex1_adv) begin
      keep_pair_hit_q <= {keep_hi_hit, keep_hit[0]};
      keep_hi_data_q  <= keep_hi_data;
      keep_read_q     <= v0_kept;
    end
  end

  assign v0_keep    = keep_valid_q[0] || keep_pair_q;
  assign v0_kept_lo = (keep_pair_q && !keep_pair_hit_q[0]) ? keep_read_q[0] : keep_data_q[0];
  assign v0_kept_hi = keep_pair_hit_q[1] ? keep_hi_data_q : keep_read_q[1];

  function automatic logic [VLEN-1:0] keep_lanes(logic [VLEN-1:0] result, logic [VLEN-1:0] kept,
                                                 logic [LANES-1:0] mask);
    for (int lane = 0; lane < LANES; lane++) begin
      if (!mask[lane]) result[lane*LANE_W+:LANE_W] = kept[lane*LANE_W+:LANE_W];
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      ex2_q         <= '0;
      ex2_v0_lane_q <= 1'b0;
      ex2_v1_lane_q <= 1'b0;
    end else if (flush) begin
      ex2_q         <= '0;
      ex2_v0_lane_q <= 1'b0;
      ex2_v1_lane_q <= 1'b0;
    end else if (ex1_adv) begin
      ex2_q <= ex1_q;
      // VEXTR writes nothing when its lane is disabled
      ex2_v0_lane_q <= (ex1_q.slot[SLOT_V0].op[27:22] != V0_EXTR) ||
          ex1_mask[0][ex1_q.slot[SLOT_V0].op[5:3]];
      ex2_v1_lane_q <= (ex1_q.slot[SLOT_V1].op[27:22] != V1_EXTR) ||
          v1_mask[ex1_q.slot[SLOT_V1].op[5:3]];
    end else if (ex2_commit) begin
      ex2_q         <= '0;
      ex2_v0_lane_q <= 1'b0;
      ex2_v1_lane_q <= 1'b0;
    end
  end

  logic          trace_trap;
  logic          trace_intr;
  cause_e        trace_cause;
  logic   [31:0] trace_pc;
  logic   [31:0] trace_next_pc;

  cas_commit u_commit (
      .clk          (clk),
      .rst          (rst),
      .ex2          (ex2_q),
      .s_result     (s_result),
      .ls_ex2       (ls_ex2),
      .ls_hold      (ls_hold),
      .ls_stall     (ls_stall),
      .ls_sync      (ls_sync),
      .data_error   (ls_error),
      .loop_eval    (loop_eval),
      .loop_sync    (loop_sync),
      .trap_sts     (trap_sts),
      .run_ctl      (run_ctl),
      .commit       (ex2_commit),
      .flush        (flush),
      .redirect     (redirect),
      .redirect_pc  (redirect_pc),
      .redirect_halt(redirect_halt),
      .loop_commit  (loop_commit),
      .trap_req     (trap_req),
      .running      (running),
      .waiting      (waiting),
      .stopped      (stopped),
      .halted       (halted_int),
      .halt_cause   (halt_cause),
      .halt_pc      (halt_pc),
      .trace_trap   (trace_trap),
      .trace_intr   (trace_intr),
      .trace_cause  (trace_cause),
      .trace_pc     (trace_pc),
      .trace_next_pc(trace_next_pc)
  );

  assign halted     = halted_int;
  assign dbg_access = halted_int || stopped;

  // --------------------------------------------------------------------------
  // Register writes at commit, load write-back and debug writes
  // --------------------------------------------------------------------------
  logic            dbg_write;
  logic            dbg_copy_hit;
  logic [VLEN-1:0] dbg_copy_written;
  logic [VLEN-1:0] dbg_copy_q;
  logic [VLEN-1:0] dbg_vector;

  assign dbg_write = dbg_access && dbg_reg.req && dbg_reg.we;

  // QPP engines, written and read in the LSU
  assign dbg_qpp_we    = dbg_write && (dbg_reg.cls == DBG_REG_QPP);
  assign dbg_qpp_idx   = dbg_reg.idx;
  assign dbg_qpp_wdata = dbg_reg.wdata;

  // A debug write replaces one word of a vector register. The other words come from a copy of
  // the selected register taken at the edge before, with that edge's writes merged as the
  // register file merges them, so the write does not use the read port that DE shares.
  always_comb begin
    dbg_copy_hit     = 1'b0;
    dbg_copy_written = '0;
    for (int w = 0; w < VW_PORTS; w++) begin
      if (v_write[w].we && v_write[w].addr == dbg_reg.idx) begin
        dbg_copy_hit = 1'b1;
        dbg_copy_written |= v_write[w].data;
      end
    end
  end

  always_ff @(posedge clk) begin
    dbg_copy_q <= dbg_copy_hit ? dbg_copy_written : dbg_v_rdata;
  end

  always_comb begin
    dbg_vector = dbg_copy_q;
    dbg_vector[32*dbg_reg.word+:32] = dbg_reg.wdata;
  end

  always_comb begin
    s_write            = '0;
    s_write[SW_S].we   = ex2_commit && ex2_q.slot[SLOT_S].sw_en;
    s_write[SW_S].addr = ex2_q.slot[SLOT_S].sw_addr;
    s_write[SW_S].data = s_result.data;
    if (dbg_write && dbg_reg.cls == DBG_REG_SCALAR) begin
      s_write[SW_S].we   = 1'b1;
      s_write[SW_S].addr = dbg_reg.idx;
      s_write[SW_S].data = dbg_reg.wdata;
    end
    s_write[SW_V0].we   = ex2_commit && ex2_q.slot[SLOT_V0].sw_en && ex2_v0_lane_q;
    s_write[SW_V0].addr = ex2_q.slot[SLOT_V0].sw_addr;
    s_write[SW_V0].data = v0_result.rd;
    s_write[SW_V1].we   = ex2_commit && ex2_q.slot[SLOT_V1].sw_en && ex2_v1_lane_q;
    s_write[SW_V1].addr = ex2_q.slot[SLOT_V1].sw_addr;
    s_write[SW_V1].data = v1_result.rd;
    for (int l = 0; l < 2; l++) begin
      s_write[SW_PINC0+l].we    = ex2_commit && ex2_q.slot[SLOT_LS0+l].sw_en;
      s_write[SW_PINC0+l].addr  = ex2_q.slot[SLOT_LS0+l].sw_addr;
      s_write[SW_PINC0+l].data  = ls_ex2[l].ptr;
      s_write[SW_LD0+l].we      = ls_wb[l].valid && !ls_wb[l].vec;
      s_write[SW_LD0+l].addr    = ls_wb[l].rd;
      s_write[SW_LD0+l].data    = ls_wb[l].data[31:0];
      s_write[SW_LD0_HI+l].we   = ls_wb[l].valid && !ls_wb[l].vec && ls_wb[l].pair;
      s_write[SW_LD0_HI+l].addr = ls_wb[l].rd | 5'd1;
      s_write[SW_LD0_HI+l].data = ls_wb[l].data[63:32];
    end

    v_write = '0;
    v_write[VW_V0].we = ex2_commit && ex2_q.slot[SLOT_V0].vw_en;
    v_write[VW_V0].addr = ex2_q.slot[SLOT_V0].vw_addr;
    v_write[VW_V0].data = v0_keep ?
        keep_lanes(v0_result.vd, v0_kept_lo, keep_mask_q[0]) : v0_result.vd;
    if (dbg_write && dbg_reg.cls == DBG_REG_VECTOR) begin
      v_write[VW_V0].we   = 1'b1;
      v_write[VW_V0].addr = dbg_reg.idx;
      v_write[VW_V0].data = dbg_vector;
    end
    v_write[VW_V0_HI].we = ex2_commit && ex2_q.slot[SLOT_V0].vw_en && ex2_q.slot[SLOT_V0].vw_pair;
    v_write[VW_V0_HI].addr = ex2_q.slot[SLOT_V0].vw_addr | 5'd1;
    v_write[VW_V0_HI].data = keep_pair_q ?
        keep_lanes(v0_result.vd1, v0_kept_hi, keep_mask_q[0]) : v0_result.vd1;
    v_write[VW_V1].we = ex2_commit && ex2_q.slot[SLOT_V1].vw_en;
    v_write[VW_V1].addr = ex2_q.slot[SLOT_V1].vw_addr;
    v_write[VW_V1].data = keep_valid_q[1] ?
        keep_lanes(v1_result.vd, keep_data_q[1], keep_mask_q[1]) : v1_result.vd;
    for (int l = 0; l < 2; l++) begin
      v_write[VW_LD0+l].we   = ls_wb[l].valid && ls_wb[l].vec;
      v_write[VW_LD0+l].addr = ls_wb[l].rd;
      v_write[VW_LD0+l].data = ls_wb[l].data;
    end

    p_write            = '0;
    p_write[PW_S].we   = ex2_commit && ex2_q.slot[SLOT_S].pw_en;
    p_write[PW_S].addr = ex2_q.slot[SLOT_S].pw_addr;
    p_write[PW_S].data = s_result.pdata;
    if (dbg_write && dbg_reg.cls == DBG_REG_PRED) begin
      p_write[PW_S].we   = 1'b1;
      p_write[PW_S].addr = dbg_reg.idx[2:0];
      p_write[PW_S].data = dbg_reg.wdata[LANES-1:0];
    end
    p_write[PW_V0].we   = ex2_commit && ex2_q.slot[SLOT_V0].pw_en;
    p_write[PW_V0].addr = ex2_q.slot[SLOT_V0].pw_addr;
    p_write[PW_V0].data = v0_result.pd;
    p_write[PW_V1].we   = ex2_commit && ex2_q.slot[SLOT_V1].pw_en;
    p_write[PW_V1].addr = ex2_q.slot[SLOT_V1].pw_addr;
    p_write[PW_V1].data = v1_result.pd;
    // Writes to p0 are dropped
    for (int w = 0; w < PW_PORTS; w++) begin
      if (p_write[w].addr == '0) p_write[w].we = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // STICKY and CYCLE
  // --------------------------------------------------------------------------
  logic [STICKY_W-1:0] sticky_next;
  logic                s_csrw;

  assign s_csrw = ex2_q.slot[SLOT_S].present && (ex2_q.slot[SLOT_S].op[27:22] == S_CSRW);

  always_comb begin
    sticky_next = sticky_q;
    if (ex2_commit) begin
      if (s_csrw) sticky_next = s_result.data[STICKY_W-1:0];
      if (ex2_q.slot[SLOT_S].present && s_result.sat) sticky_next[STK_SCALAR] = 1'b1;
      if (ex2_q.slot[SLOT_V0].present) sticky_next |= v0_result.sat;
      if (ex2_q.slot[SLOT_V1].present) sticky_next |= v1_result.sat;
    end else if (dbg_write && dbg_reg.cls == DBG_REG_CSR && dbg_reg.idx == 5'd0) begin
      sticky_next = dbg_reg.wdata[STICKY_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sticky_q <= '0;
      cycle_q  <= '0;
    end else begin
      sticky_q <= sticky_next;
      if (running || waiting) cycle_q <= cycle_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Debug register read
  // --------------------------------------------------------------------------
  // The read data leaves from a register, one cycle after the select, because the vector port
  // it borrows is addressed from the bundle in DE while the core runs.
  logic [31:0] dbg_read;

  always_comb begin
    case (dbg_reg.cls)
      DBG_REG_SCALAR: dbg_read = dbg_s_rdata;
      DBG_REG_VECTOR: dbg_read = dbg_v_rdata[32*dbg_reg.word+:32];
      DBG_REG_PRED:   dbg_read = {{(32 - LANES) {1'b0}}, dbg_p_rdata};
      DBG_REG_CSR: begin
        case (dbg_reg.idx)
          5'd0:    dbg_read = {{(32 - STICKY_W) {1'b0}}, sticky_q};
          5'd1:    dbg_read = cycle_q;
          5'd2:    dbg_read = halt_pc;
          default: dbg_read = '0;
        endcase
      end
      DBG_REG_QPP:    dbg_read = dbg_qpp_rdata;
      default:        dbg_read = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      dbg_rdata <= '0;
    end else begin
      dbg_rdata <= dbg_read;
    end
  end

  // --------------------------------------------------------------------------
  // Trace
  // --------------------------------------------------------------------------
  always_comb begin
    trace            = '0;
    trace.commit     = ex2_commit;
    trace.trap       = trace_trap;
    trace.intr       = trace_intr;
    trace.irq_source = trace_intr ? trap_sts.irq_source : '0;
    trace.cause      = trace_cause;
    trace.pc         = trace_pc;
    trace.next_pc    = trace_next_pc;
    trace.sticky_we  = (sticky_next != sticky_q);
    trace.sticky     = sticky_next;
    for (int w = 0; w < TRACE_SW && w < SW_PORTS; w++) begin
      trace.sw[w].we   = s_write[w].we;
      trace.sw[w].addr = s_write[w].addr;
      trace.sw[w].data = s_write[w].data;
    end
    for (int w = 0; w < TRACE_VW && w < VW_PORTS; w++) begin
      trace.vw[w].we   = v_write[w].we;
      trace.vw[w].addr = v_write[w].addr;
      trace.vw[w].data = v_write[w].data;
    end
    for (int w = 0; w < TRACE_PW && w < PW_PORTS; w++) begin
      trace.pw[w].we   = p_write[w].we;
      trace.pw[w].addr = p_write[w].addr;
      trace.pw[w].data = p_write[w].data;
    end
  end

endmodule

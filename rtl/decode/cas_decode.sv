// ============================================================================
// cas_decode.sv : decode, register files, interlocks and commit
// ============================================================================
module cas_decode
  import cas_pkg::*;
  import cas_decode_pkg::*;
#(
    parameter bit BUILD_M = 1'b1
) (
    input  logic                             clk,
    input  logic                             rst,
    input  logic                             fb_valid,
    input  fbundle_t                         fb,
    output logic                             fb_ready,
    output logic                             redirect,
    output logic         [31:0]              redirect_pc,
    output logic                             redirect_halt,
    output loop_commit_t                     loop_commit,
    input  loop_eval_t                       loop_eval,
    input  logic                             loop_sync,
    output loop_count_t                      loop_count,
    input  logic         [ 4:0]              count_reg,
    output logic         [31:0]              count_value,
    output logic                             count_final,
    output s_issue_t                         s_issue,
    input  s_result_t                        s_result,
    output v_issue_t                         v0_issue,
    input  v_result_t                        v0_result,
    output v_issue_t                         v1_issue,
    // V1 writes one vector, so its vd1 result is never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  v_result_t                        v1_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output ls_issue_t    [ 1:0]              ls_issue,
    input  ls_ex2_t      [ 1:0]              ls_ex2,
    input  logic                             ls_hold,
    input  logic                             ls_stall,
    input  logic                             ls_sync,
    input  ld_tag_t      [ 1:0][LD_TAGS-1:0] ld_tags,
    input  ls_wb_t       [ 1:0]              ls_wb,
    output logic                             ex1_adv,
    output logic                             ex2_commit,
    output logic                             flush,
    output trap_req_t                        trap_req,
    input  trap_sts_t                        trap_sts,
    input  run_ctl_t                         run_ctl,
    output logic                             halted,
    output halt_cause_e                      halt_cause,
    output logic         [31:0]              halt_pc,
    input  dbg_reg_req_t                     dbg_reg,
    output logic         [31:0]              dbg_rdata,
    output trace_t                           trace
);

  // ==========================================================================
  // DE
  // ==========================================================================
  bundle_t de_decoded;
  bundle_t de;

  cas_steer #(
      .BUILD_M(BUILD_M)
  ) u_steer (
      .fb     (fb),
      .priv   (trap_sts.priv),
      .bp_en  (run_ctl.bp_en),
      .bp_addr(run_ctl.bp_addr),
      .bundle (de_decoded)
  );

  // An element-wise vector op reads vd only to keep the lanes its mask leaves off. Commit takes
  // those lanes from the write made as the op entered EX2, so vd waits only for loads and a
  // masked tail right after a writer of the same vector register does not stall.
  always_comb begin
    de       = de_decoded;
    de.valid = fb_valid;
    for (int s = 0; s < SLOTS; s++) begin
      if (de_decoded.slot[s].vd_merge) de.slot[s].vr_en[2] = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Register files
  // --------------------------------------------------------------------------
  localparam int SRF_READS = 12;
  localparam int VRF_READS = 9;
  localparam int PRF_READS = 7;
  localparam int SRF_DBG = 10;
  localparam int SRF_COUNT = 11;
  localparam int VRF_DBG = 7;
  localparam int PRF_DBG = 6;

  logic     [SRF_READS-1:0][      4:0] srf_raddr;
  logic     [SRF_READS-1:0][ XLEN-1:0] srf_rdata;
  logic     [VRF_READS-1:0][      4:0] vrf_raddr;
  logic     [VRF_READS-1:0][ VLEN-1:0] vrf_rdata;
  logic     [PRF_READS-1:0][      2:0] prf_raddr;
  logic     [PRF_READS-1:0][LANES-1:0] prf_rdata;

  sw_port_t [ SW_PORTS-1:0]            s_write;
  vw_port_t [ VW_PORTS-1:0]            v_write;
  pw_port_t [ PW_PORTS-1:0]            p_write;

  logic     [ SW_PORTS-1:0]            srf_we;
  logic     [ SW_PORTS-1:0][      4:0] srf_waddr;
  logic     [ SW_PORTS-1:0][ XLEN-1:0] srf_wdata;
  logic     [ VW_PORTS-1:0]            vrf_we;
  logic     [ VW_PORTS-1:0][      4:0] vrf_waddr;
  logic     [ VW_PORTS-1:0][ VLEN-1:0] vrf_wdata;
  logic     [ PW_PORTS-1:0]            prf_we;
  logic     [ PW_PORTS-1:0][      2:0] prf_waddr;
  logic     [ PW_PORTS-1:0][LANES-1:0] prf_wdata;

  always_comb begin
    for (int w = 0; w < SW_PORTS; w++) begin
      srf_we[w]    = s_write[w].we;
      srf_waddr[w] = s_write[w].addr;
      srf_wdata[w] = s_write[w].data;
    end
    for (int w = 0; w < VW_PORTS; w++) begin
      vrf_we[w]    = v_write[w].we;
      vrf_waddr[w] = v_write[w].addr;
      vrf_wdata[w] = v_write[w].data;
    end
    for (int w = 0; w < PW_PORTS; w++) begin
      prf_we[w]    = p_write[w].we;
      prf_waddr[w] = p_write[w].addr;
      prf_wdata[w] = p_write[w].data;
    end
  end

  cas_regfile #(
      .DEPTH (NUM_SREGS),
      .WIDTH (XLEN),
      .READS (SRF_READS),
      .WRITES(SW_PORTS)
  ) u_srf (
      .clk  (clk),
      .rst  (rst),
      .raddr(srf_raddr),
      .rdata(srf_rdata),
      .we   (srf_we),
      .waddr(srf_waddr),
      .wdata(srf_wdata)
  );

  cas_regfile #(
      .DEPTH (NUM_VREGS),
      .WIDTH (VLEN),
      .READS (VRF_READS),
      .WRITES(VW_PORTS)
  ) u_vrf (
      .clk  (clk),
      .rst  (rst),
      .raddr(vrf_raddr),
      .rdata(vrf_rdata),
      .we   (vrf_we),
      .waddr(vrf_waddr),
      .wdata(vrf_wdata)
  );

  cas_regfile #(
      .DEPTH     (NUM_PREGS),
      .WIDTH     (LANES),
      .READS     (PRF_READS),
      .WRITES    (PW_PORTS),
      .FIXED_ONES(1'b1)
  ) u_prf (
      .clk  (clk),
      .rst  (rst),
      .raddr(prf_raddr),
      .rdata(prf_rdata),
      .we   (prf_we),
      .waddr(prf_waddr),
      .wdata(prf_wdata)
  );

  // --------------------------------------------------------------------------
  // Read ports by slot
  // --------------------------------------------------------------------------
  logic                                      halted_int;
  logic                                      stopped;
  logic [SLOTS-1:0][SR_PORTS-1:0][ XLEN-1:0] de_s_data;
  logic [SLOTS-1:0][VR_PORTS-1:0][ VLEN-1:0] de_v_data;
  logic [SLOTS-1:0][PR_PORTS-1:0][LANES-1:0] de_p_data;

  always_comb begin
    srf_raddr[0]            = de.slot[SLOT_S].sr_addr[0];
    srf_raddr[1]            = de.slot[SLOT_S].sr_addr[1];
    srf_raddr[4:2]          = de.slot[SLOT_LS0].sr_addr;
    srf_raddr[7:5]          = de.slot[SLOT_LS1].sr_addr;
    srf_raddr[8]            = de.slot[SLOT_V0].sr_addr[0];
    srf_raddr[9]            = de.slot[SLOT_V1].sr_addr[0];
    srf_raddr[SRF_DBG]      = dbg_reg.idx;
    srf_raddr[SRF_COUNT]    = count_reg;

    vrf_raddr[3:0]          = de.slot[SLOT_V0].vr_addr;
    vrf_raddr[6:4]          = de.slot[SLOT_V1].vr_addr[2:0];
    vrf_raddr[8]            = de.slot[SLOT_LS1].vr_addr[0];
    // The debug port borrows the LS0 read while the core is halted
    vrf_raddr[VRF_DBG]      = (halted_int || stopped) ? dbg_reg.idx : de.slot[SLOT_LS0].vr_addr[0];

    prf_raddr[0]            = de.slot[SLOT_S].pr_addr[0];
    prf_raddr[1]            = de.slot[SLOT_S].pr_addr[1];
    prf_raddr[2]            = de.slot[SLOT_LS0].pr_addr[0];
    prf_raddr[3]            = de.slot[SLOT_LS1].pr_addr[0];
    prf_raddr[4]            = de.slot[SLOT_V0].pr_addr[0];
    prf_raddr[5]            = de.slot[SLOT_V1].pr_addr[0];
    prf_raddr[PRF_DBG]      = dbg_reg.idx[2:0];

    de_s_data               = '0;
    de_s_data[SLOT_S][1:0]  = srf_rdata[1:0];
    de_s_data[SLOT_LS0]     = srf_rdata[4:2];
    de_s_data[SLOT_LS1]     = srf_rdata[7:5];
    de_s_data[SLOT_V0][0]   = srf_rdata[8];
    de_s_data[SLOT_V1][0]   = srf_rdata[9];

    de_v_data               = '0;
    de_v_data[SLOT_V0]      = vrf_rdata[3:0];
    de_v_data[SLOT_V1][2:0] = vrf_rdata[6:4];
    de_v_data[SLOT_LS0][0]  = vrf_rdata[VRF_DBG];
    de_v_data[SLOT_LS1][0]  = vrf_rdata[8];

    de_p_data               = '0;
    de_p_data[SLOT_S][1:0]  = prf_rdata[1:0];
    de_p_data[SLOT_LS0][0]  = prf_rdata[2];
    de_p_data[SLOT_LS1][0]  = prf_rdata[3];
    de_p_data[SLOT_V0][0]   = prf_rdata[4];
    de_p_data[SLOT_V1][0]   = prf_rdata[5];
  end

  // --------------------------------------------------------------------------
  // Interlock and issue
  // --------------------------------------------------------------------------
  bundle_t ex1_q;
  bundle_t ex2_q;
  logic    hazard;
  logic    ex2_slow_hit;
  logic    ex1_wait_q;
  logic    running;
  logic    waiting;
  logic    de_issue;

  cas_scoreboard u_scoreboard (
      .de          (de),
      .ex1         (ex1_q),
      .ex2         (ex2_q),
      .ld_tags     (ld_tags),
      .ls_wb       (ls_wb),
      .hazard      (hazard),
      .ex2_slow_hit(ex2_slow_hit)
  );

  assign ex1_adv  = ex1_q.valid && !ex1_wait_q && !ls_stall && !(ex2_q.valid && ls_hold);
  assign fb_ready = running && !hazard && (!ex1_q.valid || ex1_adv);
  assign de_issue = fb_valid && fb_ready && !flush;

  // ==========================================================================
  // EX1
  // ==========================================================================
  logic     [   SLOTS-1:0][SR_PORTS-1:0][ XLEN-1:0] s_held_q;
  logic     [   SLOTS-1:0][VR_PORTS-1:0][ VLEN-1:0] v_held_q;
  logic     [   SLOTS-1:0][PR_PORTS-1:0][LANES-1:0] p_held_q;
  logic     [   SLOTS-1:0][SR_PORTS-1:0][ XLEN-1:0] s_opnd;
  logic     [   SLOTS-1:0][VR_PORTS-1:0][ VLEN-1:0] v_opnd;
  logic     [   SLOTS-1:0][PR_PORTS-1:0][LANES-1:0] p_opnd;
  sw_port_t [         2:0]                          s_ex2;
  pw_port_t                                         p_ex2;
  sw_port_t [SW_PORTS-1:0]                          s_last_q;
  vw_port_t [VW_PORTS-1:0]                          v_last_q;
  pw_port_t [PW_PORTS-1:0]                          p_last_q;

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

  // Operands load from the register files and refresh from the bypass while held
  always_ff @(posedge clk) begin
    if (de_issue) begin
      s_held_q <= de_s_data;
      v_held_q <= de_v_data;
      p_held_q <= de_p_data;
    end else begin
      s_held_q <= s_opnd;
      v_held_q <= v_opnd;
      p_held_q <= p_opnd;
    end
  end

  // --------------------------------------------------------------------------
  // Bypass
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

  cas_bypass u_bypass (
      .ex1   (ex1_q),
      .s_held(s_held_q),
      .v_held(v_held_q),
      .p_held(p_held_q),
      .s_ex2 (s_ex2),
      .p_ex2 (p_ex2),
      .s_last(s_last_q),
      .v_last(v_last_q),
      .p_last(p_last_q),
      .s_opnd(s_opnd),
      .v_opnd(v_opnd),
      .p_opnd(p_opnd)
  );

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

  // Load-store operands sit in read-port order: base, descriptor, index, data
  always_comb begin
    logic   [5:0] opcode;
    amode_e       amode;
    logic         is_vec;
    logic         uses_desc;
    logic         uses_index;
    for (int l = 0; l < 2; l++) begin
      opcode = ex1_q.slot[SLOT_LS0+l].op[27:22];
      amode = amode_e'(ex1_q.slot[SLOT_LS0+l].op[11:10]);
      is_vec = (opcode == LS_VLD) || (opcode == LS_VST);
      uses_desc = (amode == AM_CIRC);
      uses_index        = (amode == AM_REG) || (amode == AM_BREV) ||
          ((amode == AM_CIRC) && !ex1_q.slot[SLOT_LS0+l].op[4]);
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

  // --------------------------------------------------------------------------
  // Register count read by fetch
  // --------------------------------------------------------------------------
  // AL reads the count of a LOOPR as it emits the setup. The register file holds the final value
  // when no bundle in DE, EX1 or EX2 and no load in flight writes that register.
  logic [NUM_SREGS-1:0] count_busy;

  always_comb begin
    count_busy = '0;
    for (int s = 0; s < SLOTS; s++) begin
      count_busy |= reg_bit(de.valid && de.slot[s].sw_en, de.slot[s].sw_addr);
      count_busy |= reg_pair(
          de.valid && de.slot[s].ld_en && !de.slot[s].ld_vec, de.slot[s].ld_pair, de.slot[s].ld_addr
      );
      count_busy |= reg_bit(ex1_q.valid && ex1_q.slot[s].sw_en, ex1_q.slot[s].sw_addr);
      count_busy |= reg_pair(
          ex1_q.valid && ex1_q.slot[s].ld_en && !ex1_q.slot[s].ld_vec,
          ex1_q.slot[s].ld_pair,
          ex1_q.slot[s].ld_addr
      );
      count_busy |= reg_bit(ex2_q.valid && ex2_q.slot[s].sw_en, ex2_q.slot[s].sw_addr);
      count_busy |= reg_pair(
          ex2_q.valid && ex2_q.slot[s].ld_en && !ex2_q.slot[s].ld_vec,
          ex2_q.slot[s].ld_pair,
          ex2_q.slot[s].ld_addr
      );
    end
    for (int l = 0; l < 2; l++) begin
      for (int t = 0; t < LD_TAGS; t++) begin
        count_busy |= reg_pair(ld_tags[l][t].valid && !ld_tags[l][t].vec, ld_tags[l][t].pair,
                               ld_tags[l][t].rd);
      end
    end
  end

  assign count_value = srf_rdata[SRF_COUNT];
  assign count_final = !count_busy[count_reg];

  // ==========================================================================
  // EX2
  // ==========================================================================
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

  // The register file write of this edge that the op in EX1 has not seen
  always_comb begin
    for (int k = 0; k < VSLOTS; k++) begin
      keep_hit[k]  = 1'b0;
      keep_data[k] = '0;
      for (int w = 0; w < VW_PORTS; w++) begin
        if (v_write[w].we && v_write[w].addr == ex1_q.slot[SLOT_V0+k].vr_addr[2]) begin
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
      ex2_v1_lane_q <= 1'b0;
    end else if (flush) begin
      ex2_q         <= '0;
      ex2_v1_lane_q <= 1'b0;
    end else if (ex1_adv) begin
      ex2_q <= ex1_q;
      // VEXTR writes nothing when its lane is disabled
      ex2_v1_lane_q <= (ex1_q.slot[SLOT_V1].op[27:22] != V1_EXTR) ||
          v1_mask[ex1_q.slot[SLOT_V1].op[5:3]];
    end else if (ex2_commit) begin
      ex2_q         <= '0;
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

  assign halted = halted_int;

  // --------------------------------------------------------------------------
  // Register writes at commit, load write-back and debug writes
  // --------------------------------------------------------------------------
  logic            dbg_write;
  logic [VLEN-1:0] dbg_vector;

  assign dbg_write = (halted_int || stopped) && dbg_reg.req && dbg_reg.we;

  always_comb begin
    dbg_vector = vrf_rdata[VRF_DBG];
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
    s_write[SW_V0].we   = ex2_commit && ex2_q.slot[SLOT_V0].sw_en;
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
    v_write[VW_V0].data = keep_valid_q[0] ?
        keep_lanes(v0_result.vd, keep_data_q[0], keep_mask_q[0]) : v0_result.vd;
    if (dbg_write && dbg_reg.cls == DBG_REG_VECTOR) begin
      v_write[VW_V0].we   = 1'b1;
      v_write[VW_V0].addr = dbg_reg.idx;
      v_write[VW_V0].data = dbg_vector;
    end
    v_write[VW_V0_HI].we = ex2_commit && ex2_q.slot[SLOT_V0].vw_en && ex2_q.slot[SLOT_V0].vw_pair;
    v_write[VW_V0_HI].addr = ex2_q.slot[SLOT_V0].vw_addr | 5'd1;
    v_write[VW_V0_HI].data = v0_result.vd1;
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

  // What was written at the last edge, for the bypass
  always_ff @(posedge clk) begin
    if (rst) begin
      s_last_q <= '0;
      v_last_q <= '0;
      p_last_q <= '0;
    end else begin
      s_last_q <= s_write;
      v_last_q <= v_write;
      p_last_q <= p_write;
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
  always_comb begin
    case (dbg_reg.cls)
      DBG_REG_SCALAR: dbg_rdata = srf_rdata[SRF_DBG];
      DBG_REG_VECTOR: dbg_rdata = vrf_rdata[VRF_DBG][32*dbg_reg.word+:32];
      DBG_REG_PRED:   dbg_rdata = {{(32 - LANES) {1'b0}}, prf_rdata[PRF_DBG]};
      default: begin
        case (dbg_reg.idx)
          5'd0:    dbg_rdata = {{(32 - STICKY_W) {1'b0}}, sticky_q};
          5'd1:    dbg_rdata = cycle_q;
          5'd2:    dbg_rdata = halt_pc;
          default: dbg_rdata = '0;
        endcase
      end
    endcase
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

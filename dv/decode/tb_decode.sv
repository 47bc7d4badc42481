// ============================================================================
// tb_decode.sv : decode and scalar slot bench
// ============================================================================
module tb_decode #(
    parameter bit BUILD_M = 1'b1
);
  import cas_pkg::*;
  import cas_decode_tb_pkg::*;
  import cas_decode_tb_gen_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG = 200000;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Unit and slots
  // --------------------------------------------------------------------------
  logic                             fb_valid;
  fbundle_t                         fb;
  logic                             fb_ready;
  logic                             redirect;
  logic         [31:0]              redirect_pc;
  logic                             redirect_halt;
  loop_commit_t                     loop_commit;
  loop_eval_t                       loop_eval;
  logic                             loop_sync;
  loop_count_t                      loop_count;
  s_issue_t                         s_issue;
  s_result_t                        s_result;
  v_issue_t                         v0_issue;
  v_result_t                        v0_result;
  v_issue_t                         v1_issue;
  v_result_t                        v1_result;
  ls_issue_t    [ 1:0]              ls_issue;
  ls_ex2_t      [ 1:0]              ls_ex2;
  logic                             ls_hold;
  logic                             ls_stall;
  logic                             ls_sync;
  ld_tag_t      [ 1:0][LD_TAGS-1:0] ld_tags;
  ls_wb_t       [ 1:0]              ls_wb;
  logic                             ex1_adv;
  logic                             ex2_commit;
  logic                             flush;
  trap_req_t                        trap_req;
  trap_sts_t                        trap_sts;
  run_ctl_t                         run_ctl;
  logic                             halted;
  halt_cause_e                      halt_cause;
  logic         [31:0]              halt_pc;
  dbg_reg_req_t                     dbg_reg;
  logic                             dbg_qpp_we;
  logic         [ 4:0]              dbg_qpp_idx;
  logic         [31:0]              dbg_qpp_wdata;
  logic         [31:0]              dbg_qpp_rdata;
  logic         [31:0]              dbg_rdata;
  trace_t                           trace;

  cas_decode #(
      .BUILD_M(BUILD_M)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .fb_valid     (fb_valid),
      .fb           (fb),
      .fb_ready     (fb_ready),
      .redirect     (redirect),
      .redirect_pc  (redirect_pc),
      .redirect_halt(redirect_halt),
      .loop_commit  (loop_commit),
      .loop_eval    (loop_eval),
      .loop_sync    (loop_sync),
      .loop_count   (loop_count),
      .s_issue      (s_issue),
      .s_result     (s_result),
      .v0_issue     (v0_issue),
      .v0_result    (v0_result),
      .v1_issue     (v1_issue),
      .v1_result    (v1_result),
      .ls_issue     (ls_issue),
      .ls_ex2       (ls_ex2),
      .ls_hold      (ls_hold),
      .ls_stall     (ls_stall),
      .ls_sync      (ls_sync),
      .ls_error     ('0),
      .ld_tags      (ld_tags),
      .ls_wb        (ls_wb),
      .ex1_adv      (ex1_adv),
      .ex2_commit   (ex2_commit),
      .flush        (flush),
      .trap_req     (trap_req),
      .trap_sts     (trap_sts),
      .run_ctl      (run_ctl),
      .halted       (halted),
      .halt_cause   (halt_cause),
      .halt_pc      (halt_pc),
      .dbg_reg      (dbg_reg),
      .dbg_qpp_we   (dbg_qpp_we),
      .dbg_qpp_idx  (dbg_qpp_idx),
      .dbg_qpp_wdata(dbg_qpp_wdata),
      .dbg_qpp_rdata(dbg_qpp_rdata),
      .dbg_rdata    (dbg_rdata),
      .trace        (trace)
  );

  cas_scalar u_scalar (
      .clk   (clk),
      .en    (ex1_adv),
      .issue (s_issue),
      .result(s_result)
  );

  tb_decode_vslot #(
      .IS_V1(1'b0)
  ) u_v0 (
      .clk   (clk),
      .en    (ex1_adv),
      .issue (v0_issue),
      .result(v0_result)
  );

  tb_decode_vslot #(
      .IS_V1(1'b1)
  ) u_v1 (
      .clk   (clk),
      .en    (ex1_adv),
      .issue (v1_issue),
      .result(v1_result)
  );

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int p_bubble = 20;
  int p_mispred = 5;
  int p_hold = 0;
  int p_stall = 0;
  int p_sync = 0;
  bit ie_reset = 1;
  bit priv_reset = 1;
  int p_irq = 0;
  int p_irq_drop = 0;
  bit nest_mode = 0;

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // --------------------------------------------------------------------------
  // Fetch stand-in with its own copy of the loop state
  // --------------------------------------------------------------------------
  logic [31:0] lp_start [2];
  logic [31:0] lp_end   [2];
  logic [31:0] lp_count [2];
  logic        lp_active[2];
  logic        lp_elem  [2];
  logic        fetch_on;
  logic [31:0] fetch_pc;

  function automatic logic [7:0] arch_tail(logic [31:0] a);
    logic [7:0] t;
    t = 8'hFF;
    for (int n = 0; n < 2; n++) begin
      if (lp_active[n] && lp_elem[n] && lp_count[n] < 8 && a >= lp_start[n] && a < lp_end[n])
        t &= 8'((9'd1 << lp_count[n]) - 9'd1);
    end
    return t;
  endfunction

  always_comb begin
    logic [31:0] next;
    logic        done;
    next = loop_commit.fallthrough;
    done = 1'b0;
    for (int n = 1; n >= 0; n--) begin
      if (!done && lp_active[n] && loop_commit.fallthrough == lp_end[n]) begin
        if (lp_count[n] > (lp_elem[n] ? 32'd8 : 32'd1)) begin
          next = lp_start[n];
          done = 1'b1;
        end
      end
    end
    loop_eval.next_pc   = next;
    loop_eval.tail_mask = arch_tail(loop_commit.pc);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      lp_active <= '{1'b0, 1'b0};
      lp_elem   <= '{1'b0, 1'b0};
      lp_count  <= '{32'd0, 32'd0};
      lp_start  <= '{32'd0, 32'd0};
      lp_end    <= '{32'd0, 32'd0};
    end else if (loop_commit.valid) begin
      if (loop_commit.setup) begin
        lp_start[loop_commit.setup_loop]  <= loop_commit.fallthrough;
        lp_end[loop_commit.setup_loop]    <= loop_commit.setup_end;
        lp_count[loop_commit.setup_loop]  <= loop_commit.setup_count;
        lp_elem[loop_commit.setup_loop]   <= loop_commit.setup_elem;
        lp_active[loop_commit.setup_loop] <= (loop_commit.setup_count != 0);
      end else if (!loop_commit.redirect) begin
        logic done;
        done = 1'b0;
        for (int n = 1; n >= 0; n--) begin
          if (!done && lp_active[n] && loop_commit.fallthrough == lp_end[n]) begin
            if (lp_count[n] > (lp_elem[n] ? 32'd8 : 32'd1)) begin
              lp_count[n] <= lp_count[n] - (lp_elem[n] ? 32'd8 : 32'd1);
              done = 1'b1;
            end else begin
              lp_count[n]  <= '0;
              lp_active[n] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fb_valid <= 1'b0;
      fb       <= '0;
      fetch_on <= 1'b0;
      fetch_pc <= '0;
    end else if (redirect) begin
      fb_valid <= 1'b0;
      fetch_pc <= redirect_pc;
      fetch_on <= !redirect_halt;
    end else begin
      if (fb_valid && fb_ready) fb_valid <= 1'b0;
      if ((!fb_valid || fb_ready) && fetch_on && !chance(p_bubble)) begin
        fbundle_t b;
        int       n;
        b         = '0;
        b.pc      = fetch_pc;
        b.no_stop = 1'b1;
        n         = 5;
        for (int i = 0; i < 5; i++) begin
          logic [31:0] a;
          a = fetch_pc + 32'(4 * i);
          if (a >= CODE_LIMIT) begin
            b.fetch_fault = 1'b1;
          end else begin
            b.syl[i] = imem[a[31:2]];
          end
          if (!b.fetch_fault && b.syl[i][31]) begin
            n         = i + 1;
            b.no_stop = 1'b0;
            break;
          end
        end
        if (b.fetch_fault) b.no_stop = 1'b0;
        b.nsyl      = 3'(n);
        b.tail_mask = arch_tail(fetch_pc);
        b.next_pc   = fetch_pc + 32'(4 * n);
        // Static prediction: direct jumps and taken-hint branches
        for (int i = 0; i < n && !b.fetch_fault; i++) begin
          if (b.syl[i][30:28] == 3'(CLS_S)) begin
            if (b.syl[i][27:22] == S_J || b.syl[i][27:22] == S_CALL)
              b.next_pc = fetch_pc + {{8{b.syl[i][21]}}, b.syl[i][21:0], 2'b00};
            if (b.syl[i][27:22] inside {[6'h38 : 6'h3D]})
              b.next_pc = fetch_pc + {{18{b.syl[i][11]}}, b.syl[i][11:0], 2'b00};
          end
        end
        if (chance(p_mispred)) b.next_pc = START_PC + 32'(4 * $urandom_range(200, 0));
        fb       <= b;
        fb_valid <= 1'b1;
        fetch_pc <= b.next_pc;
      end
    end
  end

  // Host loop-register writes are stood in for by random resync pulses
  always_ff @(posedge clk) begin
    if (rst) loop_sync <= 1'b0;
    else loop_sync <= chance(p_sync);
  end

  // --------------------------------------------------------------------------
  // Load-store stand-in, EX2 to EX4
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic         valid;
    logic [5:0]   op;
    logic [4:0]   rt;
    logic [31:0]  addr;
    logic [31:0]  ptr;
    logic         fault;
    cause_e       cause;
    logic [7:0]   mask;
    logic [63:0]  sdata;
    logic [127:0] vdata;
    logic         engine;
    logic [31:0]  desc;
  } ls_stage_t;

  ls_stage_t       ls2 [         2];
  ls_wb_t          ls3 [         2];
  ls_wb_t          ls4 [         2];
  logic      [7:0] dmem[DMEM_BYTES];

  function automatic ls_stage_t ls_agu(ls_issue_t is);
    ls_stage_t       st;
    int              size;
    logic      [5:0] op;
    op = is.op[27:22];
    // QPP syllables are checked in EX2 against the engines
    if (is_qpp_op(op)) begin
      st        = '0;
      st.valid  = is.valid;
      st.op     = op;
      st.rt     = is.op[21:17];
      st.addr   = is.base;
      st.desc   = is.desc;
      st.mask   = is.mask;
      st.vdata  = is.vdata;
      st.engine = is.op[QPP_ENGINE_BIT];
      return st;
    end
    case (op)
      LS_LW, LS_SW: size = 4;
      LS_LD, LS_SD: size = 8;
      LS_LB, LS_LBU, LS_SB: size = 1;
      LS_LH, LS_LHU, LS_SH: size = 2;
      default: size = 16;
    endcase
    st.valid = is.valid;
    st.op = op;
    st.rt = is.op[21:17];
    st.addr = is.base;
    st.ptr = (is.op[11:10] == 2'd0) ? is.base + 32'($signed(is.op[9:3]) * size) : is.base + is.inc;
    st.mask = is.mask;
    st.sdata = is.sdata;
    st.vdata = is.vdata;
    st.fault = 1'b0;
    st.cause = CAUSE_NONE;
    if (size == 16 && is.mask == 0) begin
    end else if (is.base % 32'(size == 16 ? 2 : size) != 0) begin
      st.fault = 1'b1;
      st.cause = CAUSE_MISALIGNED;
    end else if (op == LS_SW && is.base == EPC_ADDR) begin
      if (!trap_sts.priv) begin
        st.fault = 1'b1;
        st.cause = CAUSE_PRIVILEGED;
      end
    end else if (is.base + 32'(size) > DMEM_BYTES) begin
      st.fault = 1'b1;
      st.cause = op[3] ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
    end
    return st;
  endfunction

  // Engines of the stand-in, updated when a QPP syllable commits. A bundle in EX2 has every
  // older bundle committed, so the checks read them there.
  qpp_engine_t qpp_state[2];

  assign dbg_qpp_rdata = qpp_debug_word(qpp_state[dbg_qpp_idx[4]], int'(dbg_qpp_idx[3:0]));

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      ls_ex2[l].ptr   = ls2[l].ptr;
      ls_ex2[l].fault = ls2[l].valid && ls2[l].fault;
      ls_ex2[l].cause = ls2[l].cause;
      ls_ex2[l].tval  = ls2[l].addr;
      if (ls2[l].valid && ls2[l].op inside {LS_VLDQ, LS_VSTQ}) begin
        bit            fault;
        cause_e        cause;
        logic   [31:0] tval;
        qpp_check(qpp_state[ls2[l].engine], ls2[l].mask, ls2[l].op == LS_VSTQ, fault, cause, tval);
        ls_ex2[l].fault = fault;
        ls_ex2[l].cause = cause;
        ls_ex2[l].tval  = tval;
      end
      ls_wb[l]      = ls4[l];
      ld_tags[l][0] = '{valid: ls3[l].valid, vec: ls3[l].vec, pair: ls3[l].pair, rd: ls3[l].rd};
      ld_tags[l][1] = '0;
      ld_tags[l][2] = '{valid: ls4[l].valid, vec: ls4[l].vec, pair: ls4[l].pair, rd: ls4[l].rd};
    end
    ls_sync = (ls2[0].valid && ls2[0].op == LS_SW && ls2[0].addr == EPC_ADDR) ||
        (ls2[1].valid && ls2[1].op == LS_SW && ls2[1].addr == EPC_ADDR);
  end

  logic        epc_write;
  logic [31:0] epc_data;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int l = 0; l < 2; l++) begin
        ls2[l] <= '0;
        ls3[l] <= '0;
        ls4[l] <= '0;
      end
      for (int i = 0; i < DMEM_BYTES; i++) dmem[i] <= 8'(i * 7 + 3);
      for (int q = 0; q < 2; q++) begin
        qpp_state[q].base <= '0;
        qpp_state[q].k    <= '0;
        qpp_state[q].e    <= '0;
        for (int j = 0; j < QPP_LANES; j++) begin
          qpp_state[q].p[j] <= '0;
          qpp_state[q].h[j] <= '0;
        end
      end
      epc_write <= 1'b0;
      epc_data  <= '0;
      ls_hold   <= 1'b0;
      ls_stall  <= 1'b0;
    end else begin
      ls_hold   <= chance(p_hold);
      ls_stall  <= chance(p_stall);
      epc_write <= 1'b0;
      for (int l = 0; l < 2; l++) ls4[l] <= ls3[l];

      // Loads read before the stores of the same bundle write
      for (int l = 0; l < 2; l++) begin
        ls3[l] <= '0;
        if (ex2_commit && ls2[l].valid && is_qpp_op(ls2[l].op)) begin
          qpp_engine_t q;
          logic [127:0] data;
          q    = qpp_state[ls2[l].engine];
          data = ls2[l].vdata;
          for (int j = 0; j < QPP_LANES; j++) begin
            if (ls2[l].mask[j]) begin
              logic [31:0] a;
              a = qpp_lane_address(q, j);
              data[16*j+:16] = {dmem[a+1], dmem[a]};
            end
          end
          case (ls2[l].op)
            LS_QGETB: data = {64'd0, 3'd0, q.e, 3'd0, q.k, q.base};
            LS_QGETP: data = qpp_lanes(q.p);
            LS_QGETH: data = qpp_lanes(q.h);
            default:  ;
          endcase
          if (ls2[l].op inside {LS_VLDQ, LS_QGETB, LS_QGETP, LS_QGETH}) begin
            ls3[l] <= '{
                valid: 1'b1,
                vec: (ls2[l].op != LS_QGETB),
                pair: (ls2[l].op == LS_QGETB),
                rd: ls2[l].rt,
                data: data
            };
          end
        end else if (ex2_commit && ls2[l].valid && !ls2[l].op[3]) begin
          logic [127:0] data;
          data = '0;
          if (ls2[l].op == LS_VLD) begin
            data = ls2[l].vdata;
            for (int i = 0; i < 8; i++) begin
              if (ls2[l].mask[i]) data[16*i+:16] = {dmem[ls2[l].addr+2*i+1], dmem[ls2[l].addr+2*i]};
            end
          end else begin
            for (int b = 0; b < ((ls2[l].op == LS_LD) ? 8 : 4); b++)
            data[8*b+:8] = dmem[ls2[l].addr+b];
          end
          ls3[l] <= '{
              valid: 1'b1,
              vec: (ls2[l].op == LS_VLD),
              pair: (ls2[l].op == LS_LD),
              rd: ls2[l].rt,
              data: data
          };
        end
      end
      for (int l = 0; l < 2; l++) begin
        if (ex2_commit && ls2[l].valid && is_qpp_op(ls2[l].op)) begin
          qpp_engine_t q;
          q = qpp_state[ls2[l].engine];
          case (ls2[l].op)
            LS_VSTQ: begin
              for (int j = 0; j < QPP_LANES; j++) begin
                if (ls2[l].mask[j]) begin
                  logic [31:0] a;
                  a = qpp_lane_address(q, j);
                  dmem[a]   <= ls2[l].vdata[16*j+:8];
                  dmem[a+1] <= ls2[l].vdata[16*j+8+:8];
                end
              end
            end
            LS_QSETB: begin
              q.base = ls2[l].addr;
              q.k    = ls2[l].desc[12:0];
              q.e    = ls2[l].desc[28:16];
            end
            LS_QSETP: for (int j = 0; j < QPP_LANES; j++) q.p[j] = ls2[l].vdata[16*j+:13];
            LS_QSETH: for (int j = 0; j < QPP_LANES; j++) q.h[j] = ls2[l].vdata[16*j+:13];
            default:  ;
          endcase
          if (ls2[l].op inside {LS_VLDQ, LS_VSTQ}) qpp_advance(q);
          qpp_state[ls2[l].engine] <= q;
        end else if (dbg_qpp_we && l == 0) begin
          qpp_engine_t q;
          q = qpp_state[dbg_qpp_idx[4]];
          qpp_debug_write(q, int'(dbg_qpp_idx[3:0]), dbg_qpp_wdata);
          qpp_state[dbg_qpp_idx[4]] <= q;
        end else if (ex2_commit && ls2[l].valid && ls2[l].op[3]) begin
          if (ls2[l].addr == EPC_ADDR) begin
            epc_write <= 1'b1;
            epc_data  <= ls2[l].sdata[31:0];
          end else if (ls2[l].op == LS_VST) begin
            for (int i = 0; i < 8; i++) begin
              if (ls2[l].mask[i]) begin
                dmem[ls2[l].addr+2*i]   <= ls2[l].vdata[16*i+:8];
                dmem[ls2[l].addr+2*i+1] <= ls2[l].vdata[16*i+8+:8];
              end
            end
          end else begin
            for (int b = 0; b < ((ls2[l].op == LS_SD) ? 8 : 4); b++) begin
              dmem[ls2[l].addr+b] <= ls2[l].sdata[8*b+:8];
            end
          end
        end
      end

      for (int l = 0; l < 2; l++) begin
        if (flush && !ex2_commit) begin
          ls2[l] <= '0;
        end else if (ex1_adv && !flush) begin
          ls2[l] <= ls_agu(ls_issue[l]);
        end else if (ex2_commit || flush) begin
          ls2[l] <= '0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Trap state stand-in
  // --------------------------------------------------------------------------
  logic pie;
  logic ppriv;
  int   depth;

  // The nest test leaves CAUSE.INTERRUPT set on every entry with an empty
  // stack, so that the first RETT of the handler is a NEST_FAULT.
  always_ff @(posedge clk) begin
    if (rst) begin
      trap_sts            <= '0;
      trap_sts.priv       <= priv_reset;
      trap_sts.ie         <= ie_reset;
      trap_sts.tvec       <= TVEC;
      trap_sts.nest_empty <= 1'b1;
      pie                 <= 1'b0;
      ppriv               <= 1'b0;
      depth               <= 0;
    end else begin
      if (epc_write) trap_sts.epc <= epc_data;
      if (trap_req.trap) begin
        if (trap_req.fault && !trap_sts.ie) begin
          trap_sts.stopped <= 1'b1;
        end else begin
          trap_sts.epc       <= trap_req.epc;
          pie                <= trap_sts.ie;
          trap_sts.ie        <= 1'b0;
          ppriv              <= trap_sts.priv;
          trap_sts.priv      <= 1'b1;
          trap_sts.cause_int <= trap_req.intr || nest_mode;
          if (trap_req.intr) begin
            depth               <= depth + 1;
            trap_sts.nest_empty <= 1'b0;
          end
        end
      end
      if (trap_req.rett) begin
        trap_sts.priv <= ppriv;
        trap_sts.ie   <= pie;
        if (trap_sts.cause_int && depth > 0) begin
          depth               <= depth - 1;
          trap_sts.nest_empty <= (depth == 1);
        end
      end

      // Interrupt offer, dropped for a cycle after an entry as the controller does
      if (trap_req.trap && trap_req.intr) begin
        trap_sts.irq_valid <= 1'b0;
      end else if (!trap_sts.irq_valid && chance(p_irq)) begin
        trap_sts.irq_valid  <= 1'b1;
        trap_sts.irq_source <= IRQ_SRC_W'($urandom_range(IRQ_SOURCES - 1, 0));
      end else if (trap_sts.irq_valid && chance(p_irq_drop)) begin
        trap_sts.irq_valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Monitor against the reference model
  // --------------------------------------------------------------------------
  isa_model           model;
  int                 errors;
  int                 commits;
  int                 traps;
  int                 mask_misses;
  int                 redirects;
  int                 cycles;
  int                 interrupts;
  int                 waits;
  int                 vacs_commits;
  int                 fft_commits;
  int                 fft_masked;
  int                 qpp_accesses;
  int                 qpp_others;
  int                 extr_writes;
  int                 qpp_cause        [32];
  bit                 was_waiting;
  bit                 was_offered;
  cause_e             last_cause;
  load_t              expect_loads     [$];
  bit                 model_stopped;
  int                 count_forwards;
  bit                 forward_seen;
  logic               forward_loop;
  logic        [31:0] forward_count;

  // Fetch takes the count at the edge unless it is redirected there
  bit                 loop_count_seen;
  loop_count_t        loop_count_taken;

  always @(posedge clk) begin
    loop_count_seen  <= !rst && loop_count.valid && !redirect;
    loop_count_taken <= loop_count;
  end

  // Scalar LOOPR syllable of the bundle at pc, if any
  function automatic bit find_loopr(logic [31:0] pc, output logic [31:0] syl);
    syl = '0;
    for (int k = 0; k < MAX_SYL; k++) begin
      logic [31:0] word;
      word = imem[pc[31:2]+k];
      if (word[30:28] == 3'(CLS_S) && word[27:22] == S_LOOPR) begin
        syl = word;
        return 1;
      end
      if (word[STOP_BIT]) break;
    end
    return 0;
  endfunction

  // A gather or scatter in the bundle at pc
  function automatic bit find_qpp(logic [31:0] pc);
    for (int k = 0; k < MAX_SYL; k++) begin
      logic [31:0] word;
      word = imem[pc[31:2]+k];
      if (word[30:28] == 3'(CLS_LS) && word[27:22] inside {LS_VLDQ, LS_VSTQ}) return 1;
      if (word[STOP_BIT]) break;
    end
    return 0;
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR %s", $time, text);
  endtask

  always @(negedge clk) begin
    if (!rst && model != null) begin
      cycles++;
      if (u_dut.u_pipe.u_commit.mask_miss) mask_misses++;
      if (u_dut.u_pipe.ex2_commit && u_dut.u_pipe.ex2_q.slot[cas_decode_pkg::SLOT_V0].present &&
          u_dut.u_pipe.ex2_q.slot[cas_decode_pkg::SLOT_V0].op[27:22] == V0_FFT4) begin
        fft_commits++;
        if (u_dut.u_pipe.keep_mask_q[0] != '1) fft_masked++;
      end
      if (redirect) redirects++;
      if (u_dut.u_pipe.ex2_commit) begin
        for (int l = 0; l < 2; l++) begin
          if (u_dut.u_pipe.ex2_q.slot[cas_decode_pkg::SLOT_LS0+l].present && is_qpp_op(
                  u_dut.u_pipe.ex2_q.slot[cas_decode_pkg::SLOT_LS0+l].op[27:22]
              )) begin
            if (u_dut.u_pipe.ex2_q.slot[cas_decode_pkg::SLOT_LS0+l].op[27:22] inside
                {LS_VLDQ, LS_VSTQ})
              qpp_accesses++;
            else qpp_others++;
          end
        end
      end
      if (trace.sw[1].we && u_dut.u_pipe.ex2_q.slot[cas_decode_pkg::SLOT_V0].op[27:22] == V0_EXTR)
        extr_writes++;

      // A wait ends only on an offered interrupt or a halt
      if (u_dut.u_pipe.waiting && !was_waiting) waits++;
      if (was_waiting && !u_dut.u_pipe.waiting && !was_offered && !halted)
        fail("wait for interrupt ended without an offered interrupt");
      if (u_dut.u_pipe.waiting && (trace.commit || trace.trap && !trace.intr))
        fail("bundle retired during a wait for interrupt");
      was_waiting = u_dut.u_pipe.waiting;
      was_offered = trap_sts.irq_valid;

      // A forwarded count belongs to the next bundle to leave EX2, a LOOPR reading the model's
      // register; a flush drops it
      if (loop_count_seen) begin
        if (forward_seen) fail("second count forward before its LOOPR left EX2");
        forward_seen  = 1;
        forward_loop  = loop_count_taken.loop;
        forward_count = loop_count_taken.count;
        count_forwards++;
      end
      if (trace.commit || trace.trap) begin
        logic [31:0] loopr;
        bit has_loopr;
        has_loopr = find_loopr(trace.pc, loopr);
        if (trace.commit && has_loopr) begin
          if (!forward_seen) begin
            fail($sformatf("pc %h LOOPR committed without a count forward", trace.pc));
          end else if (forward_loop != loopr[21] || forward_count != model.r[loopr[16:12]]) begin
            fail($sformatf(
                 "pc %h count forward loop %0d count %h, model loop %0d count %h",
                 trace.pc,
                 forward_loop,
                 forward_count,
                 loopr[21],
                 model.r[loopr[16:12]]
                 ));
          end
        end else if (forward_seen && !has_loopr) begin
          fail($sformatf("pc %h left EX2 after a count forward without a LOOPR", trace.pc));
        end
        forward_seen = 0;
      end else if (redirect) begin
        forward_seen = 0;
      end
      if (trace.commit || trace.trap) begin
        step_t rec;
        if (trace.intr) begin
          interrupts++;
          if (!trap_sts.irq_valid || trace.irq_source != trap_sts.irq_source)
            fail($sformatf(
                 "pc %h interrupt of source %0d that was not offered", trace.pc, trace.irq_source));
          if (!trap_sts.ie) fail($sformatf("pc %h interrupt while IE is 0", trace.pc));
          model.interrupt(rec);
        end else begin
          model.step(rec);
        end
        if ($test$plusargs("verbose"))
          $display(
              "[%0t] pc %h commit %0d cause %0d trap %0d next %h %h",
              $time,
              trace.pc,
              trace.commit,
              trace.cause,
              trace.trap,
              trace.next_pc,
              imem[trace.pc[31:2]]
          );
        if (trace.commit) commits++;
        // Only VVACS writes a V0 scalar and the second register of a V0 pair together
        if (trace.commit && trace.sw[1].we && trace.vw[1].we) vacs_commits++;
        if (trace.trap) traps++;
        if (rec.pc != trace.pc) fail($sformatf("pc %h, model %h", trace.pc, rec.pc));
        if (rec.trap != trace.trap || rec.cause != trace.cause)
          fail($sformatf(
               "pc %h trap %0d cause %0d, model trap %0d cause %0d",
               trace.pc,
               trace.trap,
               trace.cause,
               rec.trap,
               rec.cause
               ));
        if (!rec.stop && rec.next_pc != trace.next_pc)
          fail($sformatf("pc %h next %h, model %h", trace.pc, trace.next_pc, rec.next_pc));
        if (rec.trap && trace.commit != (rec.cause == CAUSE_TRAP))
          fail($sformatf("pc %h commit %0d with cause %0d", trace.pc, trace.commit, rec.cause));
        model_stopped = rec.stop;
        if (trace.trap) last_cause = trace.cause;
        if (trace.trap && !trace.intr && find_qpp(trace.pc)) begin
          qpp_cause[trace.cause]++;
        end
        if (rec.trap && (trap_req.epc != rec.epc || trap_req.tval != rec.tval ||
                         trap_req.cause != rec.cause || !trap_req.trap))
          fail($sformatf(
               "pc %h trap_req epc %h tval %h cause %0d, model epc %h tval %h cause %0d",
               trace.pc,
               trap_req.epc,
               trap_req.tval,
               trap_req.cause,
               rec.epc,
               rec.tval,
               rec.cause
               ));
        if (!rec.trap && trap_req.trap) fail($sformatf("pc %h raised trap_req", trace.pc));
        // Writes made at the commit edge
        begin
          int seen;
          seen = 0;
          for (int w = 0; w < 5; w++) begin
            if (trace.sw[w].we) begin
              bit found;
              found = 0;
              seen++;
              for (int k = 0; k < rec.nsw; k++) begin
                if (rec.sw_addr[k] == int'(trace.sw[w].addr)) begin
                  found = 1;
                  if (rec.sw_data[k] != trace.sw[w].data)
                    fail($sformatf(
                         "pc %h r%0d = %h, model %h (bundle %h %h %h)",
                         trace.pc,
                         trace.sw[w].addr,
                         trace.sw[w].data,
                         rec.sw_data[k],
                         imem[trace.pc[31:2]],
                         imem[trace.pc[31:2]+1],
                         imem[trace.pc[31:2]+2]
                         ));
                end
              end
              if (!found)
                fail($sformatf("pc %h wrote r%0d, model did not", trace.pc, trace.sw[w].addr));
            end
          end
          if (seen != rec.nsw && trace.commit)
            fail($sformatf("pc %h %0d scalar writes, model %0d", trace.pc, seen, rec.nsw));
        end
        for (int l = 0; l < 2; l++) if (rec.loads[l].valid) expect_loads.push_back(rec.loads[l]);
      end

      // Load write-back, matched by register
      for (int l = 0; l < 2; l++) begin
        if (trace.sw[5+l].we || trace.vw[3+l].we) begin
          bit vec;
          int rd;
          bit found;
          found = 0;
          vec   = trace.vw[3+l].we;
          rd    = vec ? int'(trace.vw[3+l].addr) : int'(trace.sw[5+l].addr);
          for (int k = 0; k < expect_loads.size(); k++) begin
            if (expect_loads[k].vec == vec && expect_loads[k].rd == rd) begin
              found = 1;
              if (vec && expect_loads[k].data != trace.vw[3+l].data)
                fail($sformatf(
                     "vector load v%0d = %h, model %h", rd, trace.vw[3+l].data, expect_loads[k].data
                     ));
              if (!vec && expect_loads[k].data[31:0] != trace.sw[5+l].data)
                fail($sformatf(
                     "load r%0d = %h, model %h", rd, trace.sw[5+l].data, expect_loads[k].data[31:0]
                     ));
              expect_loads.delete(k);
              break;
            end
          end
          if (!found) fail($sformatf("unexpected load write-back of register %0d", rd));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Issue cycle of every bundle, by address
  // --------------------------------------------------------------------------
  int unsigned issue_cycle [int unsigned];
  int unsigned issue_clock;

  always @(negedge clk) begin
    if (rst) begin
      issue_clock = 0;
    end else begin
      issue_clock++;
      if (u_dut.de_issue) issue_cycle[u_dut.de.pc] = issue_clock;
    end
  end

  task automatic check_gaps();
    for (int k = 0; k < gen.gap_name.size(); k++) begin
      int seen;
      if (!issue_cycle.exists(gen.gap_from[k]) || !issue_cycle.exists(gen.gap_to[k])) begin
        fail($sformatf("%s: bundle %h or %h never issued", gen.gap_name[k], gen.gap_from[k],
                       gen.gap_to[k]));
        continue;
      end
      seen = int'(issue_cycle[gen.gap_to[k]]) - int'(issue_cycle[gen.gap_from[k]]);
      $display("%-32s %h to %h: %0d cycles, expected %0d", gen.gap_name[k], gen.gap_from[k],
               gen.gap_to[k], seen, gen.gap_cycles[k]);
      if (seen != gen.gap_cycles[k])
        fail($sformatf("%s: issued %0d cycles apart, expected %0d", gen.gap_name[k], seen,
                       gen.gap_cycles[k]));
    end
  endtask

  // --------------------------------------------------------------------------
  // Debug access
  // --------------------------------------------------------------------------
  // The select is held as the DBG page holds it: read data arrives one cycle after the select,
  // and a vector write merges into the register selected in the cycle before it.
  task automatic dbg_read(dbg_reg_class_e cls, int idx, int word, output logic [31:0] data);
    @(negedge clk);
    dbg_reg      = '0;
    dbg_reg.req  = 1'b1;
    dbg_reg.cls  = cls;
    dbg_reg.idx  = 5'(idx);
    dbg_reg.word = 2'(word);
    @(negedge clk);
    data    = dbg_rdata;
    dbg_reg = '0;
  endtask

  task automatic dbg_write(dbg_reg_class_e cls, int idx, int word, logic [31:0] data);
    @(negedge clk);
    dbg_reg      = '0;
    dbg_reg.cls  = cls;
    dbg_reg.idx  = 5'(idx);
    dbg_reg.word = 2'(word);
    @(negedge clk);
    dbg_reg.req   = 1'b1;
    dbg_reg.we    = 1'b1;
    dbg_reg.wdata = data;
    @(negedge clk);
    dbg_reg = '0;
  endtask

  task automatic pulse(string what, logic [31:0] pc = '0);
    @(negedge clk);
    case (what)
      "resume": run_ctl.resume = 1'b1;
      "step":   run_ctl.step = 1'b1;
      "halt":   run_ctl.halt_req = 1'b1;
      default: begin
        run_ctl.set_pc = 1'b1;
        run_ctl.dbg_pc = pc;
      end
    endcase
    @(negedge clk);
    run_ctl.resume   = 1'b0;
    run_ctl.step     = 1'b0;
    run_ctl.halt_req = 1'b0;
    run_ctl.set_pc   = 1'b0;
  endtask

  task automatic wait_halted(int limit);
    int n;
    n = 0;
    while (!halted && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (!halted) fail("core did not halt");
    // Let committed loads finish
    repeat (6) @(negedge clk);
  endtask

  task automatic compare_state();
    logic [31:0] data;
    if (expect_loads.size() != 0)
      fail($sformatf("%0d loads never written back", expect_loads.size()));
    for (int i = 0; i < 32; i++) begin
      dbg_read(DBG_REG_SCALAR, i, 0, data);
      if (data !== model.r[i]) fail($sformatf("final r%0d = %h, model %h", i, data, model.r[i]));
    end
    for (int i = 0; i < 32; i++) begin
      for (int w = 0; w < 4; w++) begin
        dbg_read(DBG_REG_VECTOR, i, w, data);
        if (data !== model.v[i][32*w+:32])
          fail($sformatf("final v%0d word %0d = %h, model %h", i, w, data, model.v[i][32*w+:32]));
      end
    end
    for (int i = 0; i < 8; i++) begin
      dbg_read(DBG_REG_PRED, i, 0, data);
      if (data !== {24'd0, model.p[i]})
        fail($sformatf("final p%0d = %h, model %h", i, data, model.p[i]));
    end
    dbg_read(DBG_REG_CSR, 0, 0, data);
    if (data !== {27'd0, model.sticky})
      fail($sformatf("final STICKY = %h, model %h", data, model.sticky));
    dbg_read(DBG_REG_CSR, 2, 0, data);
    if (data !== halt_pc) fail($sformatf("debug PC = %h, halt_pc %h", data, halt_pc));
    compare_qpp();
  endtask

  // Every word of both engines, and a read of each class that names no register
  task automatic compare_qpp();
    logic [31:0] data;
    for (int q = 0; q < 2; q++) begin
      for (int w = 0; w < 16; w++) begin
        dbg_read(DBG_REG_QPP, 16 * q + w, 0, data);
        if (data !== qpp_debug_word(model.qpp[q], w))
          fail($sformatf(
               "final Q%0d word %0d = %h, model %h", q, w, data, qpp_debug_word(model.qpp[q], w)));
      end
    end
    for (int c = 5; c < 8; c++) begin
      dbg_read(dbg_reg_class_e'(c), $urandom_range(31, 0), 0, data);
      if (data !== '0) fail($sformatf("debug class %0d read %h", c, data));
    end
  endtask

  // Engine words written while halted: BASE moves by 16 bytes, which keeps the window in the
  // data memory, and the rest is written with what it holds. A word past the fields, and a
  // class that names no register, take a write that changes nothing.
  task automatic poke_qpp(int round);
    int          q;
    int          word;
    logic [31:0] data;
    q    = round % 2;
    word = $urandom_range(9, 1);
    dbg_read(DBG_REG_QPP, 16 * q, 0, data);
    if (data !== model.qpp[q].base)
      fail($sformatf("Q%0d BASE reads %h, model %h", q, data, model.qpp[q].base));
    data ^= 32'h10;
    dbg_write(DBG_REG_QPP, 16 * q, 0, data);
    qpp_debug_write(model.qpp[q], 0, data);
    data = qpp_debug_word(model.qpp[q], word) | 32'hE000_E000;
    dbg_write(DBG_REG_QPP, 16 * q + word, 0, data);
    qpp_debug_write(model.qpp[q], word, data);
    dbg_write(DBG_REG_QPP, 16 * q + $urandom_range(15, 10), 0, $urandom());
    dbg_write(dbg_reg_class_e'($urandom_range(7, 5)), $urandom_range(31, 0), 0, $urandom());
    dbg_read(DBG_REG_QPP, 16 * q + word, 0, data);
    if (data !== qpp_debug_word(model.qpp[q], word))
      fail($sformatf(
           "Q%0d word %0d reads %h after a debug write, model %h",
           q,
           word,
           data,
           qpp_debug_word(
               model.qpp[q], word
           )
           ));
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  prog_gen gen;
  string   test;

  initial begin
    int unsigned        seed;
    int                 steps;
    logic        [31:0] data;
    logic               at_end;

    rst     = 1'b1;
    run_ctl = '0;
    at_end  = 1'b0;
    dbg_reg = '0;
    errors  = 0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($value$plusargs("bubble=%d", p_bubble));
    void'($value$plusargs("mispredict=%d", p_mispred));
    void'($value$plusargs("hold=%d", p_hold));
    void'($value$plusargs("stall=%d", p_stall));
    void'($value$plusargs("sync=%d", p_sync));
    if ($test$plusargs("user")) priv_reset = 1'b0;
    if ($test$plusargs("no_ie")) ie_reset = 1'b0;

    gen = new();
    void'($value$plusargs("units=%d", gen.unit_count));
    void'($value$plusargs("fault_kind=%d", gen.fault_kind));
    void'($value$plusargs("vacs=%d", gen.p_vacs));
    void'($value$plusargs("fft=%d", gen.p_fft));
    void'($value$plusargs("qpp=%d", gen.p_qpp));
    case (test)
      "scalar": begin
        gen.use_mem  = 0;
        gen.use_vec  = 0;
        gen.p_branch = 0;
        gen.p_loop   = 0;
        gen.p_fault  = 0;
        gen.p_mul    = 30;
      end
      "branch": begin
        gen.p_branch = 40;
        gen.p_loop   = 0;
        gen.p_fault  = 0;
      end
      "loop": begin
        gen.p_branch = 5;
        gen.p_loop   = 40;
        gen.p_fault  = 0;
      end
      "fault", "user", "double": begin
        gen.p_fault = 30;
      end
      "irq", "debug_irq": begin
        gen.p_fault     = 0;
        gen.irq_handler = 1;
        p_irq           = 2;
        p_irq_drop      = 10;
      end
      "wfi": begin
        gen.p_fault     = 0;
        gen.p_wfi       = 10;
        gen.irq_handler = 1;
        p_irq           = 3;
        p_irq_drop      = 30;
      end
      "nest": begin
        gen.fault_kind = 12;
        gen.p_fault    = 10;
        nest_mode      = 1;
      end
      // Issue distances are exact only with fetch never empty and no hold
      "vvacs", "vfft4", "qpp": begin
        p_bubble  = 0;
        p_mispred = 0;
        p_hold    = 0;
        p_stall   = 0;
        p_sync    = 0;
      end
      default: ;
    endcase
    gen.user_mode = !priv_reset;
    gen.build_n   = !BUILD_M;
    gen.build(test == "vvacs", test == "vfft4", test == "qpp");
    if ($test$plusargs("dump")) begin
      for (int a = START_PC / 4; a < gen.end_pc / 4 + 2; a++) $display("%h: %h", a * 4, imem[a]);
    end
    model = new(ie_reset, priv_reset);
    model.build_m = BUILD_M;
    model.trap_sets_int = nest_mode;

    run_ctl.start_pc = START_PC;
    run_ctl.bp_en[0] = 1'b1;
    run_ctl.bp_addr[0] = gen.end_pc;

    repeat (3) @(negedge clk);
    rst = 1'b0;
    repeat (3) @(negedge clk);
    if (!halted || halt_cause != HALT_RESET)
      fail("core did not leave reset halted with cause RESET");

    pulse("resume");

    if (test == "debug" || test == "debug_irq") begin
      // Halt, poke a register the program never writes, step, then resume. A halt request or
      // a step that stops on the end breakpoint takes its place, so the rounds end there.
      for (int round = 0; round < 6; round++) begin
        repeat ($urandom_range(120, 20)) @(negedge clk);
        if (halted) break;
        pulse("halt");
        wait_halted(200);
        if (halt_cause != HALT_DEBUG && halt_cause != HALT_BREAK) fail("halt cause is not DEBUG");
        if (halt_cause == HALT_BREAK) break;
        if (halt_pc != model.pc) fail($sformatf("halt_pc %h, model pc %h", halt_pc, model.pc));
        at_end = (halt_pc == gen.end_pc);
        data   = $urandom();
        dbg_write(DBG_REG_SCALAR, 26, 0, data);
        model.r[26] = data;
        dbg_read(DBG_REG_SCALAR, 26, 0, data);
        if (data !== model.r[26]) fail("debug write of r26 not read back");
        data = $urandom();
        dbg_write(DBG_REG_VECTOR, 31, round % 4, data);
        model.v[31][32*(round%4)+:32] = data;
        if (gen.p_qpp > 0) poke_qpp(round);
        if (at_end) break;
        steps = $urandom_range(3, 1);
        for (int s = 0; s < steps; s++) begin
          int steps_before;
          steps_before = commits + traps;
          pulse("step");
          wait_halted(200);
          if (commits + traps != steps_before + 1)
            fail($sformatf("step ran %0d bundles", commits + traps - steps_before));
          if (halt_cause != HALT_STEP && halt_cause != HALT_BREAK)
            fail("step did not halt with STEP");
          if (halt_pc != model.pc)
            fail($sformatf("step halt_pc %h, model pc %h", halt_pc, model.pc));
          at_end = (halt_pc == gen.end_pc);
          if (at_end) break;
        end
        if (at_end) break;
        pulse("set_pc", halt_pc);
        pulse("resume");
      end
    end

    if (test == "double" || test == "nest") begin
      // A double fault stops the core for good, without a halt
      int stop_commits;
      wait (model_stopped || cycles > WATCHDOG);
      if (!model_stopped) fail("model did not reach a double fault");
      if (test == "nest" && last_cause != CAUSE_NEST_FAULT)
        fail($sformatf("stopped on cause %0d, expected NEST_FAULT", last_cause));
      stop_commits = commits + traps;
      repeat (100) @(negedge clk);
      if (commits + traps != stop_commits) fail("bundles retired after a double fault");
      if (halted) fail("halted after a double fault");
      if (!trap_sts.stopped) fail("trap_req did not stop the trap unit");
      pulse("resume");
      repeat (20) @(negedge clk);
      if (commits + traps != stop_commits) fail("resume restarted a stopped core");
    end else begin
      wait_halted(WATCHDOG);
      if (halt_cause != HALT_BREAK && !at_end)
        fail($sformatf("halt cause %0d, expected BREAK", halt_cause));
      if (halt_pc != gen.end_pc) fail($sformatf("halted at %h, expected %h", halt_pc, gen.end_pc));
      compare_state();
      if (test == "vvacs" || test == "vfft4" || test == "qpp") check_gaps();
    end

    $display("test %s: %0d commits, %0d traps, %0d cycles, %0d redirects, %0d mask refetches",
             test, commits, traps, cycles, redirects, mask_misses);
    $display("loop count forwards %0d, %0d interrupts, %0d waits, %0d VVACS", count_forwards,
             interrupts, waits, vacs_commits);
    $display("%0d VFFT4, %0d of them with disabled lanes", fft_commits, fft_masked);
    $display("%0d QPP accesses, %0d QPP setups and readbacks, %0d V0 VEXTR writes", qpp_accesses,
             qpp_others, extr_writes);
    $display("QPP traps: %0d QPP_FAULT, %0d MISALIGNED, %0d LOAD_FAULT, %0d STORE_FAULT",
             qpp_cause[CAUSE_QPP_FAULT], qpp_cause[CAUSE_MISALIGNED], qpp_cause[CAUSE_LOAD_FAULT],
             qpp_cause[CAUSE_STORE_FAULT]);
    if ((test == "vvacs" || gen.p_vacs > 0) && vacs_commits == 0) fail("no VVACS committed");
    if ((test == "vfft4" || gen.p_fft > 0) && fft_masked == 0) fail("no VFFT4 with disabled lanes");
    if (test == "loop" && count_forwards == 0) fail("no LOOPR count was forwarded");
    if ((test == "qpp" || gen.p_qpp > 0) && (qpp_accesses == 0 || qpp_others == 0))
      fail("no QPP access, setup or readback committed");
    if ((test == "qpp" || gen.p_qpp > 0) && extr_writes == 0) fail("no VEXTR in V0 wrote");
    if (test == "qpp" && (qpp_cause[CAUSE_QPP_FAULT] == 0 || qpp_cause[CAUSE_MISALIGNED] == 0 ||
                          qpp_cause[CAUSE_LOAD_FAULT] == 0 || qpp_cause[CAUSE_STORE_FAULT] == 0))
      fail("a QPP fault cause was never taken");
    if ((test == "irq" || test == "debug_irq") && interrupts == 0) fail("no interrupt was taken");
    if (test == "wfi" && waits == 0) fail("no wait for interrupt was entered");
    if (test == "wfi" && ie_reset && interrupts == 0) fail("no interrupt was taken");
    if (errors == 0 && commits > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG + 5000) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule

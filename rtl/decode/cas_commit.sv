// ============================================================================
// cas_commit.sv : EX2 commit, trap entry and run control
// ============================================================================
module cas_commit
  import cas_pkg::*;
  import cas_decode_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst,
    input  bundle_t                   ex2,
    // Parts of the shared structs below belong to other consumers
    /* verilator lint_off UNUSEDSIGNAL */
    input  s_result_t                 s_result,
    input  ls_ex2_t      [       1:0] ls_ex2,
    input  logic                      ls_hold,
    input  logic                      ls_stall,
    input  logic                      ls_sync,
    input  loop_eval_t                loop_eval,
    input  logic                      loop_sync,
    input  trap_sts_t                 trap_sts,
    input  run_ctl_t                  run_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  data_error_t               data_error,
    output logic                      commit,
    output logic                      flush,
    output logic                      redirect,
    output logic         [ADDR_W-1:0] redirect_pc,
    output logic                      redirect_halt,
    output loop_commit_t              loop_commit,
    output trap_req_t                 trap_req,
    output logic                      running,
    output logic                      waiting,
    output logic                      stopped,
    output logic                      halted,
    output halt_cause_e               halt_cause,
    output logic         [ADDR_W-1:0] halt_pc,
    output logic                      trace_trap,
    output logic                      trace_intr,
    output cause_e                    trace_cause,
    output logic         [ADDR_W-1:0] trace_pc,
    output logic         [ADDR_W-1:0] trace_next_pc
);

  typedef enum logic [1:0] {
    RUN_HALTED  = 2'd0,
    RUN_RUNNING = 2'd1,
    RUN_STOPPED = 2'd2,
    RUN_WAIT    = 2'd3
  } run_state_e;

  run_state_e               state_q;
  logic                     halt_pend_q;
  halt_cause_e              pend_cause_q;
  logic                     step_mode_q;
  logic                     first_q;
  logic                     first_resume_q;
  logic                     sync_pend_q;
  logic                     init_q;
  logic        [ADDR_W-1:0] arch_pc_q;
  halt_cause_e              halt_cause_q;
  logic        [ADDR_W-1:0] halt_pc_q;
  logic                     error_pend_q;
  logic                     error_stop_q;
  logic        [ADDR_W-1:0] error_tval_q;

  // --------------------------------------------------------------------------
  // Scalar syllable of the bundle in EX2
  // --------------------------------------------------------------------------
  logic        [       5:0] s_opcode;
  logic                     is_rett;
  logic                     is_trap;
  logic                     is_wfi;
  logic                     is_setup;
  logic        [      31:0] trap_value;

  assign s_opcode   = ex2.slot[SLOT_S].op[27:22];
  assign is_rett    = ex2.slot[SLOT_S].present && (s_opcode == S_RETT);
  assign is_trap    = ex2.slot[SLOT_S].present && (s_opcode == S_TRAP);
  assign is_wfi     = ex2.slot[SLOT_S].present && (s_opcode == S_WFI);
  assign is_setup   = ex2.slot[SLOT_S].present && (s_opcode == S_LOOPI || s_opcode == S_LOOPR);
  assign trap_value = {{20{ex2.slot[SLOT_S].op[11]}}, ex2.slot[SLOT_S].op[11:0]};

  // --------------------------------------------------------------------------
  // Fault merge in the order of the cause table
  // --------------------------------------------------------------------------
  logic          fault;
  cause_e        fault_cause;
  logic   [31:0] fault_tval;

  always_comb begin
    logic [CAUSE_RANK_W-1:0] best_rank;
    fault       = 1'b1;
    fault_cause = CAUSE_NONE;
    fault_tval  = ex2.pc;
    best_rank   = CAUSE_RANK_NONE;
    if (ex2.fetch_fault) begin
      fault_cause = CAUSE_FETCH_FAULT;
    end else if (ex2.fetch_error) begin
      fault_cause = CAUSE_FETCH_ERROR;
    end else if (ex2.illegal) begin
      fault_cause = CAUSE_ILLEGAL;
    end else if (ex2.privileged) begin
      fault_cause = CAUSE_PRIVILEGED;
    end else if (is_rett && trap_sts.cause_int && trap_sts.nest_empty) begin
      fault_cause = CAUSE_NEST_FAULT;
    end else begin
      fault = 1'b0;
      for (int l = 0; l < 2; l++) begin
        if (ex2.slot[SLOT_LS0+l].present && ls_ex2[l].fault && ls_cause_rank(
                ls_ex2[l].cause
            ) < best_rank) begin
          best_rank   = ls_cause_rank(ls_ex2[l].cause);
          fault       = 1'b1;
          fault_cause = ls_ex2[l].cause;
          fault_tval  = (ls_ex2[l].cause == CAUSE_PRIVILEGED) ? ex2.pc : ls_ex2[l].tval;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Next pc of a committing bundle
  // --------------------------------------------------------------------------
  logic [ADDR_W-1:0] next_pc;
  logic              own_redirect;

  always_comb begin
    if (is_rett) begin
      next_pc = trap_sts.epc;
    end else if (is_trap) begin
      next_pc = trap_sts.tvec;
    end else if (s_result.taken) begin
      next_pc = s_result.target;
    end else if (is_setup) begin
      next_pc = ex2.fallthrough;
    end else begin
      next_pc = loop_eval.next_pc;
    end
  end

  assign own_redirect = is_rett || is_trap || s_result.taken || is_setup;

  // --------------------------------------------------------------------------
  // Resolution of EX2
  // --------------------------------------------------------------------------
  logic resolve;
  logic bp_stop;
  logic halt_now;
  logic sync_now;
  logic mask_miss;
  logic decide;
  logic take_fault;
  logic double_fault;
  logic waiting_now;
  logic wait_go;
  logic irq_ready;
  logic take_irq;
  logic commit_point;
  logic error_take;
  logic error_stop;
  logic take_error;
  logic stop_error;
  logic wake;
  logic wait_halt;
  logic enter_wait;

  assign resolve = (state_q == RUN_RUNNING) && !ls_stall && !(ex2.valid && ls_hold);
  assign bp_stop = ex2.valid && ex2.bp_hit && !first_q;
  assign halt_now = resolve && (halt_pend_q || bp_stop);
  assign sync_now = resolve && !halt_now && (loop_sync || sync_pend_q);
  assign mask_miss    = resolve && !halt_now && !sync_now && ex2.valid &&
      (ex2.tail != loop_eval.tail_mask);
  assign decide = resolve && !halt_now && !sync_now && !mask_miss;

  // The interrupt comes from controller flops and STATUS.IE only, so the take
  // adds one AND level in front of the flush.
  assign waiting_now = (state_q == RUN_WAIT);
  assign wait_go = waiting_now && !ls_stall && !halt_pend_q;
  assign commit_point = decide || wait_go;

  // A DATA_ERROR goes ahead of any interrupt and is taken in single step as
  // well. An access made with STATUS.IE at 0 stops the core at the next
  // commit point, whatever STATUS.IE is by then.
  assign error_take = error_pend_q || (data_error.valid && data_error.ie);
  assign error_stop = error_stop_q || (data_error.valid && !data_error.ie);
  assign stop_error = error_stop && commit_point;
  assign take_error = error_take && !error_stop && trap_sts.ie && commit_point;

  assign irq_ready = trap_sts.irq_valid && trap_sts.ie && !step_mode_q;
  assign take_irq = irq_ready && commit_point && !take_error && !stop_error;
  assign wake = wait_go && !trap_sts.ie && (trap_sts.irq_valid || error_take);
  assign wait_halt = waiting_now && halt_pend_q;

  assign take_fault = decide && !take_irq && !take_error && !stop_error && ex2.valid && fault;
  assign double_fault = (take_fault && !trap_sts.ie) || stop_error;
  assign commit = decide && !take_irq && !take_error && !stop_error && ex2.valid && !fault;
  assign enter_wait = commit && is_wfi && !step_mode_q;

  // --------------------------------------------------------------------------
  // Pending DATA_ERROR
  // --------------------------------------------------------------------------
  // Only the first TVAL is kept until the error is taken, and a core reset
  // drops it.
  logic [ADDR_W-1:0] error_tval;

  assign error_tval = (error_pend_q || error_stop_q) ? error_tval_q : data_error.tval;

  always_ff @(posedge clk) begin
    if (rst) begin
      error_pend_q <= 1'b0;
      error_stop_q <= 1'b0;
      error_tval_q <= '0;
    end else begin
      if (take_error || stop_error) begin
        error_pend_q <= 1'b0;
        error_stop_q <= 1'b0;
      end else begin
        error_pend_q <= error_take;
        error_stop_q <= error_stop;
      end
      if (!error_pend_q && !error_stop_q) begin
        error_tval_q <= data_error.tval;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Redirect and flush
  // --------------------------------------------------------------------------
  logic resume_go;

  assign resume_go = (state_q == RUN_HALTED) && (run_ctl.resume || run_ctl.step);

  always_comb begin
    redirect      = 1'b0;
    redirect_halt = 1'b0;
    redirect_pc   = arch_pc_q;
    if (init_q) begin
      redirect      = 1'b1;
      redirect_halt = 1'b1;
    end else if (resume_go) begin
      redirect    = 1'b1;
      redirect_pc = first_resume_q ? run_ctl.start_pc : halt_pc_q;
    end else if (halt_now || double_fault || wait_halt) begin
      redirect      = 1'b1;
      redirect_halt = 1'b1;
    end else if (sync_now || mask_miss || wake) begin
      redirect = 1'b1;
    end else if (take_fault || take_irq || take_error) begin
      redirect    = 1'b1;
      redirect_pc = trap_sts.tvec;
    end else if (enter_wait) begin
      redirect      = 1'b1;
      redirect_halt = 1'b1;
      redirect_pc   = next_pc;
    end else if (commit && (is_rett || is_trap || ls_sync || next_pc != ex2.next_pc)) begin
      redirect    = 1'b1;
      redirect_pc = next_pc;
    end
  end

  assign flush = redirect;

  // --------------------------------------------------------------------------
  // Trap entry, the one path every trap takes
  // --------------------------------------------------------------------------
  logic [ADDR_W-1:0] irq_epc;

  assign irq_epc = ex2.valid ? ex2.pc : arch_pc_q;

  always_comb begin
    trap_req = '0;
    if (take_error || stop_error) begin
      trap_req.trap  = 1'b1;
      trap_req.fault = 1'b1;
      trap_req.stop  = stop_error;
      trap_req.cause = CAUSE_DATA_ERROR;
      trap_req.epc   = irq_epc;
      trap_req.tval  = error_tval;
    end else if (take_irq) begin
      trap_req.trap       = 1'b1;
      trap_req.intr       = 1'b1;
      trap_req.irq_source = trap_sts.irq_source;
      trap_req.epc        = irq_epc;
      trap_req.tval       = irq_epc;
    end else if (take_fault) begin
      trap_req.trap  = 1'b1;
      trap_req.fault = 1'b1;
      trap_req.cause = fault_cause;
      trap_req.epc   = ex2.pc;
      trap_req.tval  = fault_tval;
    end else if (commit && is_trap) begin
      trap_req.trap  = 1'b1;
      trap_req.cause = CAUSE_TRAP;
      trap_req.epc   = ex2.fallthrough;
      trap_req.tval  = trap_value;
    end
    trap_req.rett = commit && is_rett;
  end

  // --------------------------------------------------------------------------
  // Loop state update at commit
  // --------------------------------------------------------------------------
  always_comb begin
    loop_commit             = '0;
    loop_commit.valid       = commit;
    loop_commit.pc          = ex2.pc;
    loop_commit.fallthrough = ex2.fallthrough;
    loop_commit.redirect    = own_redirect;
    loop_commit.setup       = is_setup;
    loop_commit.setup_loop  = ex2.slot[SLOT_S].op[21];
    loop_commit.setup_elem  = ex2.slot[SLOT_S].op[20];
    loop_commit.setup_end   = s_result.target;
    loop_commit.setup_count = s_result.data;
  end

  // --------------------------------------------------------------------------
  // Run control
  // --------------------------------------------------------------------------
  logic retired;

  assign retired = commit || (take_fault && !double_fault) || take_irq || take_error;

  always_ff @(posedge clk) begin
    if (rst) begin
      state_q        <= RUN_HALTED;
      halt_pend_q    <= 1'b0;
      pend_cause_q   <= HALT_DEBUG;
      step_mode_q    <= 1'b0;
      first_q        <= 1'b0;
      first_resume_q <= 1'b1;
      sync_pend_q    <= 1'b0;
      init_q         <= 1'b1;
      arch_pc_q      <= '0;
      halt_cause_q   <= HALT_RESET;
      halt_pc_q      <= '0;
    end else begin
      init_q <= 1'b0;

      if (loop_sync && !sync_now) sync_pend_q <= 1'b1;
      if (sync_now) sync_pend_q <= 1'b0;

      if (commit) begin
        arch_pc_q <= next_pc;
      end else if ((take_fault && !double_fault) || take_irq || take_error) begin
        arch_pc_q <= trap_sts.tvec;
      end

      if (retired) first_q <= 1'b0;

      if ((state_q == RUN_RUNNING || state_q == RUN_WAIT) && run_ctl.halt_req && !halt_pend_q) begin
        halt_pend_q  <= 1'b1;
        pend_cause_q <= HALT_DEBUG;
      end
      if (retired && step_mode_q) begin
        halt_pend_q  <= 1'b1;
        pend_cause_q <= HALT_STEP;
        step_mode_q  <= 1'b0;
      end

      case (state_q)
        RUN_HALTED: begin
          if (run_ctl.set_pc) begin
            halt_pc_q      <= run_ctl.dbg_pc;
            first_resume_q <= 1'b0;
          end
          if (resume_go) begin
            state_q        <= RUN_RUNNING;
            arch_pc_q      <= first_resume_q ? run_ctl.start_pc : halt_pc_q;
            first_resume_q <= 1'b0;
            first_q        <= 1'b1;
            step_mode_q    <= run_ctl.step;
            halt_pend_q    <= 1'b0;
            sync_pend_q    <= 1'b0;
          end
        end
        RUN_RUNNING: begin
          if (double_fault) begin
            state_q <= RUN_STOPPED;
          end else if (halt_now) begin
            state_q      <= RUN_HALTED;
            halt_pend_q  <= 1'b0;
            step_mode_q  <= 1'b0;
            halt_cause_q <= halt_pend_q ? pend_cause_q : HALT_BREAK;
            halt_pc_q    <= arch_pc_q;
          end else if (enter_wait) begin
            state_q <= RUN_WAIT;
          end
        end
        RUN_WAIT: begin
          if (wait_halt) begin
            state_q      <= RUN_HALTED;
            halt_pend_q  <= 1'b0;
            halt_cause_q <= pend_cause_q;
            halt_pc_q    <= arch_pc_q;
          end else if (stop_error) begin
            state_q <= RUN_STOPPED;
          end else if (take_irq || take_error || wake) begin
            state_q <= RUN_RUNNING;
          end
        end
        default: ;
      endcase
    end
  end

  assign running = (state_q == RUN_RUNNING);
  assign waiting = waiting_now;
  assign stopped = (state_q == RUN_STOPPED);
  assign halted = (state_q == RUN_HALTED);
  assign halt_cause = halt_cause_q;
  // Until the first resume or a debug write, the next bundle is the start address
  assign halt_pc = first_resume_q ? run_ctl.start_pc : halt_pc_q;

  // --------------------------------------------------------------------------
  // Trace of the bundle leaving EX2
  // --------------------------------------------------------------------------
  assign trace_trap = take_fault || take_irq || take_error || stop_error || (commit && is_trap);
  assign trace_intr = take_irq;
  always_comb begin
    if (take_error || stop_error) begin
      trace_cause = CAUSE_DATA_ERROR;
    end else if (take_fault) begin
      trace_cause = fault_cause;
    end else if (commit && is_trap) begin
      trace_cause = CAUSE_TRAP;
    end else begin
      trace_cause = CAUSE_NONE;
    end
  end
  assign trace_pc = (take_irq || take_error || stop_error) ? irq_epc : ex2.pc;
  assign trace_next_pc = (take_fault || take_irq || take_error || stop_error) ?
      (double_fault ? trace_pc : trap_sts.tvec) : next_pc;

endmodule

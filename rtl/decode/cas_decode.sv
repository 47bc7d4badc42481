// ============================================================================
// cas_decode.sv : decode unit, operand read and pipeline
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
    input  v_result_t                        v1_result,
    output ls_issue_t    [ 1:0]              ls_issue,
    input  ls_ex2_t      [ 1:0]              ls_ex2,
    input  logic                             ls_hold,
    input  logic                             ls_stall,
    input  logic                             ls_sync,
    input  data_error_t                      ls_error,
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
    output logic                             dbg_qpp_we,
    output logic         [ 4:0]              dbg_qpp_idx,
    output logic         [31:0]              dbg_qpp_wdata,
    input  logic         [31:0]              dbg_qpp_rdata,
    output logic         [31:0]              dbg_rdata,
    output trace_t                           trace
);

  // ==========================================================================
  // Register files and operands
  // ==========================================================================
  bundle_t                                          de;
  logic                                             de_issue;
  bundle_t                                          ex1_q;
  bundle_t                                          ex2_q;
  logic     [   SLOTS-1:0][SR_PORTS-1:0][ XLEN-1:0] s_opnd;
  logic     [   SLOTS-1:0][VR_PORTS-1:0][ VLEN-1:0] v_opnd;
  logic     [   SLOTS-1:0][PR_PORTS-1:0][LANES-1:0] p_opnd;
  logic     [         1:0][    VLEN-1:0]            v0_kept;
  sw_port_t [         2:0]                          s_ex2;
  pw_port_t                                         p_ex2;
  sw_port_t [SW_PORTS-1:0]                          s_write;
  vw_port_t [VW_PORTS-1:0]                          v_write;
  pw_port_t [PW_PORTS-1:0]                          p_write;
  logic                                             dbg_access;
  logic     [    XLEN-1:0]                          dbg_s_rdata;
  logic     [    VLEN-1:0]                          dbg_v_rdata;
  logic     [   LANES-1:0]                          dbg_p_rdata;

  cas_operands #(
      .BUILD_M(BUILD_M)
  ) u_operands (
      .clk        (clk),
      .rst        (rst),
      .fb_valid   (fb_valid),
      .fb         (fb),
      .priv       (trap_sts.priv),
      .bp_en      (run_ctl.bp_en),
      .bp_addr    (run_ctl.bp_addr),
      .de_issue   (de_issue),
      .ex1        (ex1_q),
      .ex2        (ex2_q),
      .s_ex2      (s_ex2),
      .p_ex2      (p_ex2),
      .ld_tags    (ld_tags),
      .count_reg  (count_reg),
      .dbg_idx    (dbg_reg.idx),
      .dbg_access (dbg_access),
      .s_write    (s_write),
      .v_write    (v_write),
      .p_write    (p_write),
      .de         (de),
      .s_opnd     (s_opnd),
      .v_opnd     (v_opnd),
      .p_opnd     (p_opnd),
      .v0_kept    (v0_kept),
      .count_value(count_value),
      .count_final(count_final),
      .dbg_s_rdata(dbg_s_rdata),
      .dbg_v_rdata(dbg_v_rdata),
      .dbg_p_rdata(dbg_p_rdata)
  );

  // ==========================================================================
  // EX1, EX2 and commit
  // ==========================================================================
  cas_pipe u_pipe (
      .clk          (clk),
      .rst          (rst),
      .fb_valid     (fb_valid),
      .fb_ready     (fb_ready),
      .de           (de),
      .de_issue     (de_issue),
      .ex1_q        (ex1_q),
      .ex2_q        (ex2_q),
      .s_opnd       (s_opnd),
      .v_opnd       (v_opnd),
      .p_opnd       (p_opnd),
      .v0_kept      (v0_kept),
      .s_ex2        (s_ex2),
      .p_ex2        (p_ex2),
      .s_write      (s_write),
      .v_write      (v_write),
      .p_write      (p_write),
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
      .ls_error     (ls_error),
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
      .dbg_access   (dbg_access),
      .dbg_s_rdata  (dbg_s_rdata),
      .dbg_v_rdata  (dbg_v_rdata),
      .dbg_p_rdata  (dbg_p_rdata),
      .dbg_qpp_we   (dbg_qpp_we),
      .dbg_qpp_idx  (dbg_qpp_idx),
      .dbg_qpp_wdata(dbg_qpp_wdata),
      .dbg_qpp_rdata(dbg_qpp_rdata),
      .dbg_rdata    (dbg_rdata),
      .trace        (trace)
  );

endmodule

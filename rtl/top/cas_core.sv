// ============================================================================
// cas_core.sv : core pipeline grouping, fetch to write-back
// ============================================================================
module cas_core
  import cas_pkg::*;
#(
    parameter bit BUILD_M = 1'b1,
    parameter int ROW_W   = DTCM_ROW_W_M
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  core_rst,

    // Memories, lookups and control registers
    cas_mpu_if.requester          mpu_fetch,
    cas_mpu_if.requester          mpu_ls0,
    cas_mpu_if.requester          mpu_ls1,
    cas_dtcm_if.requester         dtcm_ls0,
    cas_dtcm_if.requester         dtcm_ls1,
    cas_regbus_if.master          core_rb,
    cas_regbus_if.slave           loop_rb,
    cas_itcm_host_if.fetch        itcm_host,
    cas_refill_if.cache           refill,

    // Instruction cache settings and counters
    input  icache_ctl_t           icache_ctl,
    output icache_sts_t           icache_sts,

    // Trap unit
    output trap_req_t             trap_req,
    input  trap_sts_t             trap_sts,
    input  logic                  mpu_changed,
    output logic                  ls_pending,

    // Run control and debug
    input  run_ctl_t              run_ctl,
    output logic                  halted,
    output halt_cause_e           halt_cause,
    output logic [ADDR_W-1:0]     halt_pc,
    input  dbg_reg_req_t          dbg_reg,
    output logic [31:0]           dbg_rdata,

    output trace_t                trace
);

  // --------------------------------------------------------------------------
  // Fetch to decode
  // --------------------------------------------------------------------------
  logic                           fb_valid;
  fbundle_t                       fb;
  logic                           fb_ready;
  logic                           redirect;
  logic [ADDR_W-1:0]              redirect_pc;
  logic                           redirect_halt;
  loop_commit_t                   loop_commit;
  loop_eval_t                     loop_eval;
  logic                           loop_sync;
  loop_count_t                    loop_count;
  logic [4:0]                     count_reg;
  logic [31:0]                    count_value;
  logic                           count_final;

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  s_issue_t                       s_issue;
  s_result_t                      s_result;
  v_issue_t                       v0_issue;
  v_result_t                      v0_result;
  v_issue_t                       v1_issue;
  v_result_t                      v1_result;
  ls_issue_t [1:0]                ls_issue;
  ls_ex2_t   [1:0]                ls_ex2;
  logic                           ls_hold;
  logic                           ls_stall;
  logic                           ls_sync;
  data_error_t                    ls_error;
  ld_tag_t   [1:0][LD_TAGS-1:0]   ld_tags;
  ls_wb_t    [1:0]                ls_wb;
  logic                           ex1_adv;
  logic                           ex2_commit;
  logic                           flush;

  // --------------------------------------------------------------------------
  // Debug access to the QPP engines
  // --------------------------------------------------------------------------
  logic                           dbg_qpp_we;
  logic [4:0]                     dbg_qpp_idx;
  logic [31:0]                    dbg_qpp_wdata;
  logic [31:0]                    dbg_qpp_rdata;

  cas_fetch #(
      .BUILD_M(BUILD_M)
  ) u_fetch (
      .clk          (clk),
      .rst          (rst),
      .core_rst     (core_rst),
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
      .count_reg    (count_reg),
      .count_value  (count_value),
      .count_final  (count_final),
      .priv         (trap_sts.priv),
      .domain       (trap_sts.domain),
      .mpu_changed  (mpu_changed),
      .mpu_fetch    (mpu_fetch),
      .loop_rb      (loop_rb),
      .itcm_host    (itcm_host),
      .icache_ctl   (icache_ctl),
      .icache_sts   (icache_sts),
      .refill       (refill)
  );

  cas_decode #(
      .BUILD_M(BUILD_M)
  ) u_decode (
      .clk          (clk),
      .rst          (core_rst),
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
      .count_reg    (count_reg),
      .count_value  (count_value),
      .count_final  (count_final),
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

  cas_v0 #(
      .BUILD_M(BUILD_M)
  ) u_v0 (
      .clk   (clk),
      .en    (ex1_adv),
      .issue (v0_issue),
      .result(v0_result)
  );

  cas_v1 #(
      .BUILD_M(BUILD_M)
  ) u_v1 (
      .clk   (clk),
      .en    (ex1_adv),
      .issue (v1_issue),
      .result(v1_result)
  );

  cas_lsu #(
      .BUILD_M(BUILD_M),
      .ROW_W  (ROW_W)
  ) u_lsu (
      .clk          (clk),
      .rst          (core_rst),
      .issue        (ls_issue),
      .ex1_adv      (ex1_adv),
      .ex2_commit   (ex2_commit),
      .flush        (flush),
      .priv         (trap_sts.priv),
      .domain       (trap_sts.domain),
      .ex2          (ls_ex2),
      .hold         (ls_hold),
      .stall        (ls_stall),
      .sync         (ls_sync),
      .ie           (trap_sts.ie),
      .error        (ls_error),
      .ld_tags      (ld_tags),
      .wb           (ls_wb),
      .pending      (ls_pending),
      .mpu_ls0      (mpu_ls0),
      .mpu_ls1      (mpu_ls1),
      .dtcm_ls0     (dtcm_ls0),
      .dtcm_ls1     (dtcm_ls1),
      .core_rb      (core_rb),
      .dbg_qpp_we   (dbg_qpp_we),
      .dbg_qpp_idx  (dbg_qpp_idx),
      .dbg_qpp_wdata(dbg_qpp_wdata),
      .dbg_qpp_rdata(dbg_qpp_rdata)
  );

endmodule

// ============================================================================
// cas_fetch.sv : instruction fetch unit
// ============================================================================
module cas_fetch
  import cas_pkg::*;
  import cas_fetch_pkg::*;
#(
    parameter bit BUILD_M = 1'b1
) (
    input  logic                                 clk,
    input  logic                                 rst,
    input  logic                                 core_rst,
    output logic                                 fb_valid,
    output fbundle_t                             fb,
    input  logic                                 fb_ready,
    input  logic                                 redirect,
    input  logic                  [  ADDR_W-1:0] redirect_pc,
    input  logic                                 redirect_halt,
    input  loop_commit_t                         loop_commit,
    output loop_eval_t                           loop_eval,
    output logic                                 loop_sync,
    input  logic                                 priv,
    input  logic                  [DOMAIN_W-1:0] domain,
    input  logic                                 mpu_changed,
           cas_mpu_if.requester                  mpu_fetch,
           cas_regbus_if.slave                   loop_rb,
           cas_itcm_host_if.fetch                itcm_host
);

  logic unused_build;
  assign unused_build = BUILD_M;

  // --------------------------------------------------------------------------
  // Internal connections
  // --------------------------------------------------------------------------
  loop_set_t                                    arch_loops;
  logic                                         fetch_req;
  logic      [ LINE_NUM_W-1:0]                  fetch_line;
  logic                                         fetch_window;
  logic                                         fetch_gnt;
  logic      [            1:0][ITCM_LINE_W-1:0] fetch_data;
  logic                                         host_write;
  logic      [            1:0]                  push_valid;
  fq_entry_t [            1:0]                  push_entry;
  logic      [            1:0]                  pop;
  logic                                         head_update;
  logic      [  SYL_IDX_W-1:0]                  head_first;
  logic      [            1:0]                  view_valid;
  fq_entry_t [            1:0]                  view;
  logic      [QUEUE_CNT_W-1:0]                  queue_count;
  logic                                         restart;
  logic      [     ADDR_W-1:0]                  restart_pc;
  logic                                         restart_suppress;
  loop_set_t                                    restart_loops;
  logic                                         setup_valid;
  logic                                         setup_loop;
  loop_reg_t                                    setup_reg;
  logic                                         resync;
  logic                                         queue_flush;

  assign resync      = host_write || mpu_changed;
  assign queue_flush = redirect || restart;

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------
  cas_loop u_loop (
      .clk        (clk),
      .rst        (core_rst),
      .loop_commit(loop_commit),
      .loop_eval  (loop_eval),
      .loops      (arch_loops),
      .loop_sync  (loop_sync),
      .loop_rb    (loop_rb)
  );

  cas_itcm u_itcm (
      .clk         (clk),
      .rst         (rst),
      .fetch_req   (fetch_req),
      .fetch_line  (fetch_line),
      .fetch_window(fetch_window),
      .fetch_gnt   (fetch_gnt),
      .fetch_data  (fetch_data),
      .host_write  (host_write),
      .host        (itcm_host)
  );

  cas_fetch_line u_line (
      .clk             (clk),
      .rst             (core_rst),
      .redirect        (redirect),
      .redirect_pc     (redirect_pc),
      .redirect_halt   (redirect_halt),
      .arch_loops      (arch_loops),
      .restart         (restart),
      .restart_pc      (restart_pc),
      .restart_suppress(restart_suppress),
      .restart_loops   (restart_loops),
      .setup_valid     (setup_valid),
      .setup_loop      (setup_loop),
      .setup_reg       (setup_reg),
      .queue_count     (queue_count),
      .fetch_req       (fetch_req),
      .fetch_line      (fetch_line),
      .fetch_window    (fetch_window),
      .fetch_gnt       (fetch_gnt),
      .fetch_data      (fetch_data),
      .priv            (priv),
      .domain          (domain),
      .mpu             (mpu_fetch),
      .push_valid      (push_valid),
      .push_entry      (push_entry)
  );

  cas_fetch_queue u_queue (
      .clk        (clk),
      .rst        (core_rst),
      .flush      (queue_flush),
      .push_valid (push_valid),
      .push_entry (push_entry),
      .pop        (pop),
      .head_update(head_update),
      .head_first (head_first),
      .view_valid (view_valid),
      .view       (view),
      .count      (queue_count)
  );

  cas_align u_align (
      .clk             (clk),
      .rst             (core_rst),
      .redirect        (redirect),
      .redirect_pc     (redirect_pc),
      .redirect_halt   (redirect_halt),
      .arch_loops      (arch_loops),
      .resync          (resync),
      .view_valid      (view_valid),
      .view            (view),
      .pop             (pop),
      .head_update     (head_update),
      .head_first      (head_first),
      .restart         (restart),
      .restart_pc      (restart_pc),
      .restart_suppress(restart_suppress),
      .restart_loops   (restart_loops),
      .setup_valid     (setup_valid),
      .setup_loop      (setup_loop),
      .setup_reg       (setup_reg),
      .fb_valid        (fb_valid),
      .fb              (fb),
      .fb_ready        (fb_ready)
  );

endmodule

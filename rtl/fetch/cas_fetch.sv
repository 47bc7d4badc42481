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
    input  loop_count_t                          loop_count,
    output logic                  [         4:0] count_reg,
    input  logic                  [        31:0] count_value,
    input  logic                                 count_final,
    input  logic                                 priv,
    input  logic                  [DOMAIN_W-1:0] domain,
    input  logic                                 mpu_changed,
           cas_mpu_if.requester                  mpu_fetch,
           cas_regbus_if.slave                   loop_rb,
           cas_itcm_host_if.fetch                itcm_host,
    input  icache_ctl_t                          icache_ctl,
    output icache_sts_t                          icache_sts,
           cas_refill_if.cache                   refill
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
  logic      [LINE_ADDR_W-1:0]                  fetch_pc_line;
  logic      [            1:0][ITCM_LINE_W-1:0] fetch_data;
  logic      [            1:0][ITCM_LINE_W-1:0] itcm_data;
  logic      [            1:0][ITCM_LINE_W-1:0] cache_data;
  logic      [            1:0]                  cache_cached;
  logic      [            1:0]                  cache_miss;
  logic      [            1:0]                  cache_error;
  logic                                         cache_hold;
  logic                                         cache_changed;
  logic                                         pf_look;
  logic      [     ADDR_W-1:0]                  pf_addr;
  logic                                         look_allow;
  logic                                         f2_wait;
  logic      [            1:0]                  f2_wait_lines;
  logic                                         code_changed;
  logic                                         host_write;
  logic      [ITCM_ADDR_W-1:0]                  host_write_addr;
  logic      [            1:0]                  push_valid;
  fq_entry_t [            1:0]                  push_entry;
  logic      [            1:0]                  pop;
  logic                                         head_update;
  logic      [  SYL_IDX_W-1:0]                  head_first;
  logic      [            1:0]                  view_valid;
  fq_entry_t [            1:0]                  view;
  logic      [QUEUE_CNT_W-1:0]                  queue_count;
  logic      [QUEUE_AHEAD-1:0]                  ahead_valid;
  fq_span_t  [QUEUE_AHEAD-1:0]                  ahead;
  logic                                         skip;
  logic      [AHEAD_IDX_W-1:0]                  skip_drop;
  logic      [  SYL_IDX_W-1:0]                  skip_first;
  logic                                         park;
  logic                                         restart;
  logic      [     ADDR_W-1:0]                  restart_pc;
  logic                                         restart_suppress;
  logic                                         restart_aligned;
  logic                                         uncut;
  logic                                         trim;
  logic      [QUEUE_CNT_W-1:0]                  trim_keep;
  logic      [  SYL_CNT_W-1:0]                  trim_last;
  loop_set_t                                    restart_loops;
  logic      [      LOOPS-1:0]                  restart_moved;
  logic                                         setup_valid;
  logic                                         setup_loop;
  loop_reg_t                                    setup_reg;
  logic                                         resync;
  logic                                         queue_flush;
  logic                                         zero_jump;
  logic      [     ADDR_W-1:0]                  zero_from;
  logic      [     ADDR_W-1:0]                  zero_to;

  // A cache setting or invalidation drops queued and buffered code as an MPU write does
  assign code_changed = mpu_changed || cache_changed;
  assign resync      = host_write || code_changed;
  assign queue_flush = redirect || (restart && !trim && !uncut) || park;

  // --------------------------------------------------------------------------
  // Loop buffer connections
  // --------------------------------------------------------------------------
  logic                         emit;
  logic                         replay;
  logic                         prefetched;
  logic        [    ADDR_W-1:0] src_pc;
  logic        [    ADDR_W-1:0] fallthrough;
  logic        [    ADDR_W-1:0] next_pc;
  logic                         plain;
  lbuf_entry_t                  emit_entry;
  loop_set_t                    loops_eff;
  loop_set_t                    loops_next;
  logic                         lbuf_hit;
  logic        [    ADDR_W-1:0] lbuf_start;
  logic        [    ADDR_W-1:0] lbuf_end;
  lbuf_entry_t                  lbuf_entry;
  logic        [LBUF_IDX_W-1:0] lbuf_index;
  logic        [LBUF_IDX_W-1:0] lbuf_last_index;
  logic                         lbuf_load_head;
  logic                         lbuf_load_next;
  logic                         lbuf_capturing;
  logic                         lbuf_complete;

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
      .clk            (clk),
      .rst            (rst),
      .fetch_req      (fetch_req),
      .fetch_line     (fetch_line),
      .fetch_window   (fetch_window),
      .fetch_gnt      (fetch_gnt),
      .fetch_data     (itcm_data),
      .host_write     (host_write),
      .host_write_addr(host_write_addr),
      .host           (itcm_host)
  );

  cas_icache u_icache (
      .clk          (clk),
      .rst          (rst),
      .core_rst     (core_rst),
      .ctl          (icache_ctl),
      .sts          (icache_sts),
      .changed      (cache_changed),
      .mpu_changed  (mpu_changed),
      .mpu_drain    (loop_rb.drain),
      .look         (fetch_gnt),
      .look_line    (fetch_pc_line),
      .look_window  (fetch_window),
      .look_allow   (look_allow),
      .look_priv    (priv),
      .hold         (cache_hold),
      .pf_look      (pf_look),
      .pf_addr      (pf_addr),
      .f2_cached    (cache_cached),
      .f2_miss      (cache_miss),
      .f2_error     (cache_error),
      .f2_data      (cache_data),
      .f2_wait      (f2_wait),
      .f2_wait_lines(f2_wait_lines),
      .f1_flush     (redirect || park || restart),
      .bus          (refill)
  );

  // F2 line source, from the registered select of each
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      fetch_data[k] = cache_cached[k] ? cache_data[k] : itcm_data[k];
    end
  end

  cas_fetch_line u_line (
      .clk             (clk),
      .rst             (core_rst),
      .redirect        (redirect),
      .redirect_pc     (redirect_pc),
      .redirect_halt   (redirect_halt),
      .arch_loops      (arch_loops),
      .loop_count      (loop_count),
      .park            (park),
      .restart         (restart),
      .restart_pc      (restart_pc),
      .restart_suppress(restart_suppress),
      .restart_aligned (restart_aligned),
      .restart_loops   (restart_loops),
      .restart_moved   (restart_moved),
      .restart_base    (loops_eff),
      .setup_valid     (setup_valid),
      .setup_loop      (setup_loop),
      .setup_reg       (setup_reg),
      .queue_count     (queue_count),
      .fetch_req       (fetch_req),
      .fetch_line      (fetch_line),
      .fetch_window    (fetch_window),
      .fetch_gnt       (fetch_gnt),
      .fetch_data      (fetch_data),
      .fetch_pc_line   (fetch_pc_line),
      .cache_hold      (cache_hold),
      .cache_cached    (cache_cached),
      .cache_miss      (cache_miss),
      .cache_error     (cache_error),
      .pf_look         (pf_look),
      .pf_addr         (pf_addr),
      .look_allow      (look_allow),
      .f2_wait         (f2_wait),
      .f2_wait_lines   (f2_wait_lines),
      .priv            (priv),
      .domain          (domain),
      .mpu             (mpu_fetch),
      .push_valid      (push_valid),
      .push_entry      (push_entry),
      .zero_jump       (zero_jump),
      .zero_from       (zero_from),
      .zero_to         (zero_to)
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
      .trim       (trim),
      .trim_keep  (trim_keep),
      .trim_last  (trim_last),
      .skip       (skip),
      .uncut      (uncut),
      .skip_drop  (skip_drop),
      .skip_first (skip_first),
      .view_valid (view_valid),
      .view       (view),
      .ahead_valid(ahead_valid),
      .ahead      (ahead),
      .count      (queue_count)
  );

  cas_align u_align (
      .clk             (clk),
      .rst             (core_rst),
      .redirect        (redirect),
      .redirect_pc     (redirect_pc),
      .redirect_halt   (redirect_halt),
      .arch_loops      (arch_loops),
      .loop_count      (loop_count),
      .count_reg       (count_reg),
      .count_value     (count_value),
      .count_final     (count_final),
      .resync          (resync),
      .zero_jump       (zero_jump),
      .zero_from       (zero_from),
      .zero_to         (zero_to),
      .view_valid      (view_valid),
      .view            (view),
      .ahead_valid     (ahead_valid),
      .ahead           (ahead),
      .pop             (pop),
      .head_update     (head_update),
      .head_first      (head_first),
      .park            (park),
      .restart         (restart),
      .restart_pc      (restart_pc),
      .restart_suppress(restart_suppress),
      .restart_aligned (restart_aligned),
      .restart_loops   (restart_loops),
      .restart_moved   (restart_moved),
      .trim            (trim),
      .trim_keep       (trim_keep),
      .trim_last       (trim_last),
      .skip            (skip),
      .uncut           (uncut),
      .skip_drop       (skip_drop),
      .skip_first      (skip_first),
      .setup_valid     (setup_valid),
      .setup_loop      (setup_loop),
      .setup_reg       (setup_reg),
      .fb_valid        (fb_valid),
      .fb              (fb),
      .fb_ready        (fb_ready),
      .emit            (emit),
      .replay          (replay),
      .prefetched      (prefetched),
      .src_pc          (src_pc),
      .fallthrough     (fallthrough),
      .next_pc         (next_pc),
      .plain           (plain),
      .emit_entry      (emit_entry),
      .loops_eff       (loops_eff),
      .loops_next      (loops_next),
      .lbuf_hit        (lbuf_hit),
      .lbuf_start      (lbuf_start),
      .lbuf_end        (lbuf_end),
      .lbuf_entry      (lbuf_entry),
      .lbuf_index      (lbuf_index),
      .lbuf_last_index (lbuf_last_index),
      .lbuf_load_head  (lbuf_load_head),
      .lbuf_load_next  (lbuf_load_next)
  );

  cas_lbuf u_lbuf (
      .clk             (clk),
      .rst             (core_rst),
      .priv            (priv),
      .domain          (domain),
      .mpu_changed     (code_changed),
      .host_write      (host_write),
      .host_write_addr (host_write_addr),
      .flush           (redirect),
      .emit            (emit),
      .replay          (replay),
      .emit_pc         (src_pc),
      .emit_fallthrough(fallthrough),
      .emit_next_pc    (next_pc),
      .emit_plain      (plain),
      .emit_entry      (emit_entry),
      .emit_loops      (loops_eff),
      .emit_loops_next (loops_next),
      .hit             (lbuf_hit),
      .tag_start       (lbuf_start),
      .tag_end         (lbuf_end),
      .load_head       (lbuf_load_head),
      .load_next       (lbuf_load_next),
      .entry           (lbuf_entry),
      .index           (lbuf_index),
      .last_index      (lbuf_last_index),
      .capturing       (lbuf_capturing),
      .complete        (lbuf_complete)
  );

endmodule

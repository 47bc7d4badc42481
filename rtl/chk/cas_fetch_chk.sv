// ============================================================================
// cas_fetch_chk.sv : fetch unit assertions
// ============================================================================
module cas_fetch_chk
  import cas_pkg::*;
  import cas_fetch_pkg::*;
(
    input logic                        clk,
    input logic                        rst_in,
    input logic                        core_rst_in,
    input logic      [QUEUE_CNT_W-1:0] queue_count,
    input logic      [            1:0] pop,
    input logic      [            1:0] push_valid,
    input logic      [            1:0] view_valid,
    input logic                        queue_flush,
    input logic      [QUEUE_PTR_W-1:0] queue_head,
    input logic      [QUEUE_DEPTH-1:0] queue_head_hot,
    input logic      [QUEUE_DEPTH-1:0] queue_view_slot,
    input logic                        queue_view_empty,
    input logic                        fb_valid,
    input fbundle_t                    fb,
    input logic                        fb_ready,
    input logic                        skid_valid,
    input logic                        redirect,
    input logic                        commit_valid,
    input logic                        commit_setup,
    input loop_set_t                   arch_loops,
    input logic                        rb_req,
    input logic                        rb_we,
    input logic                        rb_commit,
    input logic                        rb_err,
    input logic                        fetch_gnt,
    input logic                        host_req,
    input logic                        host_we,
    input logic      [ITCM_ADDR_W-1:0] host_addr,
    input logic                        host_gnt,
    input logic                        host_rvalid,
    input logic                        priv,
    input logic      [   DOMAIN_W-1:0] domain,
    input logic                        mpu_changed,
    input loop_set_t                   loops_eff,
    input logic                        emit,
    input logic                        replay,
    input logic                        prefetched,
    input logic                        lbuf_capturing,
    input logic                        lbuf_complete,
    input logic      [     ADDR_W-1:0] lbuf_start,
    input logic      [     ADDR_W-1:0] lbuf_end,
    input logic                        lbuf_priv,
    input logic      [   DOMAIN_W-1:0] lbuf_domain,
    input logic                        lbuf_write_inside,
    input logic                        ram_we,
    input logic                        ram_read,
    input logic                        trim,
    input logic      [QUEUE_CNT_W-1:0] trim_keep,
    input logic                        skip,
    input logic      [AHEAD_IDX_W-1:0] skip_drop,
    input logic                        uncut,
    input logic                        head_update,
    input logic      [QUEUE_AHEAD-1:0] ahead_valid,
    input logic                        restart,
    input logic                        setup_valid,
    input logic                        setup_pending,
    input logic                        setup_loopr,
    input logic                        count_final,
    input logic                        followed,
    input logic                        followed_q,
    input logic                        zero_go,
    input logic                        redo,
    input logic                        f2_valid,
    input logic                        f2_retry,
    input loop_set_t                   line_loops
);

  // --------------------------------------------------------------------------
  // Reset gate
  // --------------------------------------------------------------------------
  logic rst;
  logic core_rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (),
      .rst   (rst)
  );

  cas_chk_reset_gate u_core_reset_gate (
      .clk   (clk),
      .rst_in(core_rst_in),
      .seen  (),
      .rst   (core_rst)
  );

  logic rb_write;

  assign rb_write = rb_req && rb_we && rb_commit && !rb_err;

  // --------------------------------------------------------------------------
  // Fetch queue
  // --------------------------------------------------------------------------
  a_queue_bound :
  assert property (@(posedge clk) disable iff (core_rst) queue_count <= QUEUE_CNT_W'(QUEUE_DEPTH));

  a_queue_pop_head :
  assert property (@(posedge clk) disable iff (core_rst) pop != 2'd0 |-> view_valid[0]);

  a_queue_pop_follow :
  assert property (@(posedge clk) disable iff (core_rst) pop == 2'd2 |-> view_valid[1]);

  a_queue_pop_range :
  assert property (@(posedge clk) disable iff (core_rst) pop != 2'd3);

  a_queue_push_order :
  assert property (@(posedge clk) disable iff (core_rst) push_valid[1] |-> push_valid[0]);

  a_queue_flush_empty :
  assert property (@(posedge clk) disable iff (core_rst) queue_flush |=> queue_count == '0);

  a_queue_head_hot :
  assert property (@(posedge clk) disable iff (core_rst)
      queue_head_hot == QUEUE_DEPTH'(1) << queue_head);

  a_queue_view_select :
  assert property (@(posedge clk) disable iff (core_rst)
      queue_view_empty == (queue_count == '0) &&
      queue_view_slot == (queue_count == '0 ? '0 : queue_head_hot));

  // --------------------------------------------------------------------------
  // Queue cuts, skips and restored lines for new loops
  // --------------------------------------------------------------------------
  a_queue_one_edit :
  assert property (@(posedge clk) disable iff (core_rst) $onehot0({trim, skip, uncut}));

  a_queue_skip_no_pop :
  assert property (@(posedge clk) disable iff (core_rst)
      skip || uncut |-> pop == 2'd0 && !head_update);

  a_queue_skip_target :
  assert property (@(posedge clk) disable iff (core_rst) skip || uncut |-> ahead_valid[skip_drop]);

  a_queue_trim_keep :
  assert property (@(posedge clk) disable iff (core_rst)
      trim |-> trim_keep <= QUEUE_CNT_W'(QUEUE_DEPTH));

  a_queue_uncut_restart :
  assert property (@(posedge clk) disable iff (core_rst) uncut |-> restart && !queue_flush);

  a_queue_uncut_one :
  assert property (@(posedge clk) disable iff (core_rst) uncut && !redirect |=> queue_count == 1);

  // --------------------------------------------------------------------------
  // Loops of no trips
  // --------------------------------------------------------------------------
  a_zero_window :
  assert property (@(posedge clk) disable iff (core_rst) zero_go |-> f2_valid && !f2_retry);

  a_zero_drop_read :
  assert property (@(posedge clk) disable iff (core_rst) zero_go |=> !f2_valid);

  a_redo_drop_read :
  assert property (@(posedge clk) disable iff (core_rst) redo |=> !f2_valid);

  a_followed_no_restart :
  assert property (@(posedge clk) disable iff (core_rst) followed |-> !restart && followed_q);

  a_followed_cleared :
  assert property (@(posedge clk) disable iff (core_rst) redirect |=> !followed_q);

  a_skip_inactive :
  assert property (@(posedge clk) disable iff (core_rst)
      !(loops_eff[0].skip && loops_eff[0].active) && !(loops_eff[1].skip && loops_eff[1].active) &&
      !(line_loops[0].skip && line_loops[0].active) &&
      !(line_loops[1].skip && line_loops[1].active));

  a_skip_known :
  assert property (@(posedge clk) disable iff (core_rst)
      !(loops_eff[0].skip && loops_eff[0].pending) && !(loops_eff[1].skip && loops_eff[1].pending));

  // --------------------------------------------------------------------------
  // Register counts read in AL
  // --------------------------------------------------------------------------
  a_final_count_known :
  assert property (@(posedge clk) disable iff (core_rst)
      setup_valid && setup_loopr |-> setup_pending == !count_final);

  // --------------------------------------------------------------------------
  // Bundle handshake
  // --------------------------------------------------------------------------
  a_fb_stable :
  assert property (@(posedge clk) disable iff (core_rst)
      fb_valid && !fb_ready && !redirect |=> fb_valid && $stable(
      fb
  ));

  a_skid_behind_fb :
  assert property (@(posedge clk) disable iff (core_rst) skid_valid |-> fb_valid && !emit);

  a_skid_catches :
  assert property (@(posedge clk) disable iff (core_rst)
      fb_valid && !fb_ready && emit && !redirect |=> skid_valid);

  a_fb_nsyl :
  assert property (@(posedge clk) disable iff (core_rst)
      fb_valid |-> fb.nsyl != 3'd0 && fb.nsyl <= 3'(MAX_SYL));

  a_fb_no_stop :
  assert property (@(posedge clk) disable iff (core_rst)
      fb_valid && fb.no_stop |-> fb.nsyl == 3'(MAX_SYL));

  // --------------------------------------------------------------------------
  // Loop registers change only at a commit or a register write
  // --------------------------------------------------------------------------
  a_loop_change :
  assert property (@(posedge clk) disable iff (core_rst) !commit_valid && !rb_write |=> $stable(
      arch_loops
  ));

  a_loop_count_active :
  assert property (@(posedge clk) disable iff (core_rst)
      commit_valid && !commit_setup && !rb_write |=>
      arch_loops[0].count <= $past(
      arch_loops[0].count
  ) && arch_loops[1].count <= $past(
      arch_loops[1].count
  ));

  // --------------------------------------------------------------------------
  // Pending register counts
  // --------------------------------------------------------------------------
  a_arch_count_known :
  assert property (@(posedge clk) disable iff (core_rst)
      !arch_loops[0].pending && !arch_loops[1].pending);

  a_redirect_count_known :
  assert property (@(posedge clk) disable iff (core_rst)
      redirect |=> !loops_eff[0].pending && !loops_eff[1].pending);

  a_pending_active :
  assert property (@(posedge clk) disable iff (core_rst)
      (!loops_eff[0].pending || loops_eff[0].active) &&
      (!loops_eff[1].pending || loops_eff[1].active));

  // --------------------------------------------------------------------------
  // ITCM host port
  // --------------------------------------------------------------------------
  a_host_hold :
  assert property (@(posedge clk) disable iff (rst) host_req && !host_gnt |=> host_req && $stable(
      host_addr
  ) && $stable(
      host_we
  ));

  a_host_rvalid :
  assert property (@(posedge clk) disable iff (rst) host_rvalid |-> $past(
      host_req && host_gnt && !host_we
  ));

  a_host_read_data :
  assert property (@(posedge clk) disable iff (rst)
      host_req && host_gnt && !host_we |=> host_rvalid);

  a_port_exclusive :
  assert property (@(posedge clk) disable iff (rst) !(fetch_gnt && host_gnt));

  // --------------------------------------------------------------------------
  // Loop buffer
  // --------------------------------------------------------------------------
  logic tags_match;

  always_comb begin
    tags_match = 1'b0;
    for (int n = 0; n < LOOPS; n++) begin
      if (loops_eff[n].active && loops_eff[n].start_pc == lbuf_start &&
          loops_eff[n].end_pc == lbuf_end) begin
        tags_match = 1'b1;
      end
    end
  end

  a_lbuf_replay_complete :
  assert property (@(posedge clk) disable iff (core_rst) replay |-> lbuf_complete);

  a_lbuf_replay_tags :
  assert property (@(posedge clk) disable iff (core_rst)
      replay && emit |-> tags_match && priv == lbuf_priv && domain == lbuf_domain);

  a_lbuf_port :
  assert property (@(posedge clk) disable iff (core_rst) !(ram_we && ram_read));

  a_lbuf_capture_idle :
  assert property (@(posedge clk) disable iff (core_rst) !(lbuf_capturing && replay));

  a_lbuf_mpu_invalid :
  assert property (@(posedge clk) disable iff (core_rst)
      mpu_changed |=> !lbuf_complete && !lbuf_capturing && !replay);

  a_lbuf_write_invalid :
  assert property (@(posedge clk) disable iff (core_rst)
      lbuf_write_inside |=> !lbuf_complete && !lbuf_capturing && !replay);

  a_lbuf_no_itcm_read :
  assert property (@(posedge clk) disable iff (core_rst) replay && !prefetched |-> !fetch_gnt);

endmodule

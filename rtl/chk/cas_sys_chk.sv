// ============================================================================
// cas_sys_chk.sv : host port and register bus assertions
// ============================================================================
module cas_sys_chk (
    input logic clk,
    input logic rst_in,

    // Host AXI4 slave
    input logic        awvalid,
    input logic        awready,
    input logic        wvalid,
    input logic        wready,
    input logic        arvalid,
    input logic        arready,
    input logic        bvalid,
    input logic        bready,
    input logic [ 5:0] b_payload,
    input logic        rvalid,
    input logic        rready,
    input logic [38:0] r_payload,

    // Host memory requests
    input logic        dtcm_req,
    input logic        dtcm_gnt,
    input logic [ 7:0] dtcm_bank_sel,
    input logic [63:0] dtcm_be,
    input logic        itcm_req,
    input logic        itcm_gnt,
    input logic        itcm_we,
    input logic [15:0] itcm_addr,
    input logic [35:0] itcm_payload,

    // Register bus
    input logic        host_rb_req,
    input logic        host_rb_ready,
    input logic [48:0] host_rb_payload,
    input logic        core_rb_req,
    input logic        core_rb_we,
    input logic        core_rb_ready,
    input logic        core_rb_err,
    input logic        core_rb_promise,
    input logic [48:0] core_rb_payload,
    input logic        core_rb_blocked,
    input logic        host_grant,
    input logic        core_grant,
    input logic [ 4:0] slave_req,
    input logic        mpu_rb_we,
    input logic        mpu_rb_commit,
    input logic        mpu_rb_ready,
    input logic        mpu_rb_err,
    input logic [ 3:0] mpu_rb_page,
    input logic        host_mem_pending,
    input logic        check_advance,

    // Flop FIFOs
    input logic w_fifo_push,
    input logic w_fifo_full,
    input logic w_fifo_pop,
    input logic w_fifo_empty,
    input logic r_fifo_push,
    input logic r_fifo_full,
    input logic r_fifo_pop,
    input logic r_fifo_empty
);

  // --------------------------------------------------------------------------
  // Reset gate
  // --------------------------------------------------------------------------
  logic reset_seen;
  logic rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (reset_seen),
      .rst   (rst)
  );

  localparam logic [3:0] PAGE_MPU = 4'h4;
  localparam int HOST_WAIT_MAX = 4;

  // --------------------------------------------------------------------------
  // Port reset
  // --------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |-> !awready && !wready && !arready);

  // --------------------------------------------------------------------------
  // AXI response channels hold until taken
  // --------------------------------------------------------------------------
  a_b_stable :
  assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid && $stable(
      b_payload
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid && $stable(
      r_payload
  ));

  // --------------------------------------------------------------------------
  // Memory requests hold until granted
  // --------------------------------------------------------------------------
  a_dtcm_hold :
  assert property (@(posedge clk) disable iff (rst) dtcm_req && !dtcm_gnt |=> dtcm_req && $stable(
      dtcm_bank_sel
  ) && $stable(
      dtcm_be
  ));

  a_dtcm_one_bank :
  assert property (@(posedge clk) disable iff (rst) dtcm_req |-> $onehot(dtcm_bank_sel));

  a_itcm_hold :
  assert property (@(posedge clk) disable iff (rst) itcm_req && !itcm_gnt |=> itcm_req && $stable(
      {itcm_we, itcm_addr, itcm_payload}
  ));

  // --------------------------------------------------------------------------
  // Register bus
  // --------------------------------------------------------------------------
  a_host_rb_hold :
  assert property (@(posedge clk) disable iff (rst)
      host_rb_req && !host_rb_ready |=> host_rb_req && $stable(
      host_rb_payload
  ));

  a_one_owner :
  assert property (@(posedge clk) disable iff (rst) !(host_grant && core_grant));

  a_core_blocked_by_host :
  assert property (@(posedge clk) disable iff (rst) host_grant |-> !core_rb_ready);

  a_one_slave :
  assert property (@(posedge clk) disable iff (rst) $onehot0(slave_req));

  a_host_wait_bound :
  assert property (@(posedge clk) disable iff (rst)
      (host_rb_req && !host_grant) [* HOST_WAIT_MAX] |=> host_grant);

  a_core_served_when_alone :
  assert property (@(posedge clk) disable iff (rst) core_rb_req && !host_rb_req |-> core_grant);

  // A core write accepted outside a promised cycle is promised the next one
  a_core_promise_made :
  assert property (@(posedge clk) disable iff (rst)
      core_rb_req && core_rb_we && core_rb_ready && !core_rb_err && !core_rb_promise |=>
      core_rb_promise);

  a_core_promise_source :
  assert property (@(posedge clk) disable iff (rst) core_rb_promise |-> $past(
      core_rb_req && core_rb_we && core_rb_ready && !core_rb_err && !core_rb_promise
  ));

  // The core asks again with the same write, and the arbiter holds none of it back
  a_core_promise_kept :
  assert property (@(posedge clk) disable iff (rst) core_rb_promise && core_rb_req && $stable(
      core_rb_payload
  ) |-> core_grant && !core_rb_blocked);

  // No host access checked under old MPU settings is still waiting when they change
  a_mpu_write_ordered :
  assert property (@(posedge clk) disable iff (rst)
      slave_req[1] && mpu_rb_we && mpu_rb_commit && mpu_rb_ready && !mpu_rb_err &&
      mpu_rb_page == PAGE_MPU |-> !host_mem_pending && !check_advance);

  // --------------------------------------------------------------------------
  // FIFOs
  // --------------------------------------------------------------------------
  a_w_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (rst) w_fifo_push |-> !w_fifo_full);

  a_w_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (rst) w_fifo_pop |-> !w_fifo_empty);

  a_r_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (rst) r_fifo_push |-> !r_fifo_full);

  a_r_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (rst) r_fifo_pop |-> !r_fifo_empty);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_host_starved :
  cover property (@(posedge clk) disable iff (rst)
      (host_rb_req && !host_grant) [* HOST_WAIT_MAX] ##1 host_grant);

  c_r_fifo_full :
  cover property (@(posedge clk) disable iff (rst) r_fifo_full);

  c_mpu_hold :
  cover property (@(posedge clk) disable iff (rst)
      mpu_rb_we && mpu_rb_page == PAGE_MPU && host_mem_pending);

  logic unused_inputs;
  assign unused_inputs = ^{awvalid, wvalid, arvalid};

endmodule

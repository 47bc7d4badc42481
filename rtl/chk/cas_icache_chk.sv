// ============================================================================
// cas_icache_chk.sv : instruction cache and refill assertions
// ============================================================================
module cas_icache_chk
  import cas_pkg::*;
  import cas_fetch_pkg::*;
#(
    parameter int SETS  = IC_SETS,
    parameter int TAG_W = IC_TAG_W
) (
    input logic                                                         clk,
    input logic                                                         rst_in,
    input logic                                                         core_rst,
    input logic [  IC_HALVES-1:0][    IC_WAYS-1:0][SETS-1:0][TAG_W-1:0] tag_q,
    input logic [  IC_HALVES-1:0][    IC_WAYS-1:0][SETS-1:0]            valid_q,
    input logic [  IC_HALVES-1:0]                                       start,
    input logic [  IC_HALVES-1:0]                                       cacheable,
    input logic                                                         look_allow,
    input logic                                                         mpu_drain,
    input logic [  IC_HALVES-1:0]                                       install,
    input logic [  IC_HALVES-1:0]                                       drop,
    input logic [  IC_HALVES-1:0]                                       slot_dropped,
    input logic [  IC_HALVES-1:0]                                       slot_error,
    input logic                                                         inv_all_q,
    input logic                                                         inv_line_q,
    input logic [LINE_ADDR_W-1:0]                                       inv_target_q,
    input logic [  IC_HALVES-1:0][LINE_ADDR_W-1:0]                      slot_line,
    input logic                                                         ar_valid,
    input logic                                                         ar_ready,
    input logic [     ADDR_W-1:0]                                       ar_addr,
    input logic                                                         r_valid,
    input logic                                                         r_last,
    input logic [            1:0]                                       order_count,
    input logic                                                         beat_slot,
    input logic [  IC_HALVES-1:0]                                       slot_busy,
    input logic [  IC_HALVES-1:0]                                       slot_full,
    input logic [  IC_HALVES-1:0]                                       need,
    input logic [  IC_HALVES-1:0]                                       tag_hit,
    input logic [  IC_HALVES-1:0]                                       in_slot,
    input logic [  IC_HALVES-1:0]                                       forward,
    input logic [  IC_HALVES-1:0]                                       demand,
    input logic                                                         pf_start,
    input logic                                                         hold,
    input logic                                                         f1_flush
);

  logic rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (),
      .rst   (rst)
  );

  // --------------------------------------------------------------------------
  // Reads on the bus
  // --------------------------------------------------------------------------
  logic [2:0] reads_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + 3'(ar_valid && ar_ready) - 3'(r_valid && r_last);
    end
  end

  a_two_reads :
  assert property (@(posedge clk) disable iff (rst) reads_q <= 3'd2)
  else $error("%0d refills outstanding", reads_q);

  a_order_count :
  assert property (@(posedge clk) disable iff (rst) reads_q == 3'(order_count))
  else $error("order queue holds %0d reads, the bus %0d", order_count, reads_q);

  // A read beat always finds its slot taking data, so it is never stalled
  a_beat_taken :
  assert property (@(posedge clk) disable iff (rst)
    r_valid |-> reads_q != '0 && slot_busy[beat_slot] && !slot_full[beat_slot])
  else $error("refill beat with no slot taking data");

  a_request_stable :
  assert property (@(posedge clk) disable iff (rst) ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_addr
  ))
  else $error("refill request changed before it was taken");

  a_request_aligned :
  assert property (@(posedge clk) disable iff (rst) ar_valid |-> ar_addr[4:0] == '0)
  else $error("refill request %08h not aligned to a line", ar_addr);

  // --------------------------------------------------------------------------
  // Starts and installs
  // --------------------------------------------------------------------------
  a_start_allowed :
  assert property (@(posedge clk) disable iff (rst)
    (start != '0) |-> look_allow && !mpu_drain && !core_rst && ((start & ~cacheable) == '0))
  else $error("refill started without an execute grant of a cacheable line");

  // A line becomes valid only from a refill that no invalidation covered
  a_install_clean :
  assert property (@(posedge clk) disable iff (rst)
    (install != '0) |-> ((install & (slot_dropped | drop | slot_error)) == '0) && !inv_all_q)
  else $error("install of a dropped or failed refill");

  a_inv_all :
  assert property (@(posedge clk) disable iff (rst) inv_all_q |=> valid_q == '0)
  else $error("a line stayed valid over an invalidation of all lines");

  for (genvar h = 0; h < IC_HALVES; h++) begin : g_half
    a_inv_slot :
    assert property (@(posedge clk) disable iff (rst)
      inv_line_q && inv_target_q[0] == 1'(h) && slot_busy[h] && slot_line[h] == inv_target_q
      |=> slot_dropped[h] || !slot_busy[h])
    else $error("refill of an invalidated line not dropped");

    for (genvar s = 0; s < SETS; s++) begin : g_set
      // At most one valid copy of a line
      a_one_copy :
      assert property (@(posedge clk) disable iff (rst)
        !(valid_q[h][0][s] && valid_q[h][1][s] && tag_q[h][0][s] == tag_q[h][1][s]))
      else $error("two valid copies of one line in half %0d set %0d", h, s);
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic [IC_HALVES-1:0] hit_seen;
  logic [IC_HALVES-1:0] miss_seen;
  logic                 both_missed;
  logic                 in_flight;
  logic                 refill_dropped;
  logic                 refill_failed;
  logic                 reset_in_flight;
  logic                 wait_dropped;

  assign hit_seen        = need & cacheable & tag_hit;
  assign miss_seen       = demand;
  assign both_missed     = demand == '1;
  assign in_flight       = (need & cacheable & in_slot & ~forward) != '0;
  assign refill_dropped  = (drop & slot_busy & ~slot_full) != '0;
  assign refill_failed   = (slot_full & slot_error) != '0;
  assign reset_in_flight = core_rst && (slot_busy & ~slot_full) != '0;
  assign wait_dropped    = hold && f1_flush;

  // The simulator adds members of its own to a covergroup, which lint sees
  // as unused signals
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup icache_cg;
    cp_hit_even: coverpoint hit_seen[0] {bins seen = {1'b1};}
    cp_hit_odd: coverpoint hit_seen[1] {bins seen = {1'b1};}
    cp_miss_even: coverpoint miss_seen[0] {bins seen = {1'b1};}
    cp_miss_odd: coverpoint miss_seen[1] {bins seen = {1'b1};}
    cp_both_missed: coverpoint both_missed {bins seen = {1'b1};}
    cp_prefetch: coverpoint pf_start {bins seen = {1'b1};}
    cp_in_flight: coverpoint in_flight {bins seen = {1'b1};}
    cp_refill_dropped: coverpoint refill_dropped {bins seen = {1'b1};}
    cp_refill_failed: coverpoint refill_failed {bins seen = {1'b1};}
    cp_reset_in_flight: coverpoint reset_in_flight {bins seen = {1'b1};}
    cp_wait_dropped: coverpoint wait_dropped {bins seen = {1'b1};}
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */

  icache_cg icache_cov = new();

  always @(posedge clk) begin
    if (!rst_in) icache_cov.sample();
  end

endmodule

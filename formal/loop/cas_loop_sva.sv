// ============================================================================
// cas_loop_sva.sv : simulation copy of the loop sequencing properties
// ============================================================================
module cas_loop_sva
  import cas_pkg::*;
  import cas_fetch_pkg::*;
(
    input logic                         clk,
    input logic                         rst,
    input loop_commit_t                 loop_commit,
    input loop_eval_t                   loop_eval,
    input loop_set_t                    loops,
    input logic                         rb_req,
    input logic                         rb_we,
    input logic         [RB_ADDR_W-1:0] rb_addr,
    input logic                         rb_commit,
    input logic                         rb_ready,
    input logic                         rb_err
);

  localparam logic [31:0] PASS_COUNT_MAX = 32'd64;
  localparam int PASS_W = 8;

  // ==========================================================================
  // Reference evaluation
  // ==========================================================================
  logic                    evaluate;
  logic [ LOOPS-1:0]       hit;
  logic [ LOOPS-1:0]       back;
  logic [ LOOPS-1:0]       setup_hit;
  logic [ LOOPS-1:0]       write_any;
  logic [ LOOPS-1:0]       write_count;
  logic [ LOOPS-1:0]       write_mode;
  logic [ LOOPS-1:0][31:0] step;
  logic                    shared_back;
  logic [ADDR_W-1:0]       expect_pc;
  logic [ LANES-1:0]       expect_mask;
  logic                    rb_write;

  logic                    unused;

  assign rb_write = rb_req && rb_we && rb_commit && rb_ready && !rb_err;
  assign unused   = ^{loop_commit.setup_end, rb_addr[RB_ADDR_W-1:5], rb_addr[1:0]};

  always_comb begin
    for (int n = 0; n < LOOPS; n++) begin
      step[n]        = loops[n].elem ? 32'd8 : 32'd1;
      setup_hit[n]   = loop_commit.valid && loop_commit.setup && loop_commit.setup_loop == 1'(n);
      write_any[n]   = rb_write && rb_addr[4] == 1'(n);
      write_count[n] = write_any[n] && rb_addr[3:2] == LOOP_COUNT[3:2];
      write_mode[n]  = write_any[n] && rb_addr[3:2] == LOOP_MODE[3:2];
    end
  end

  assign evaluate = loop_commit.valid && !loop_commit.setup && !loop_commit.redirect;
  assign hit[1] = evaluate && loops[1].active && loops[1].end_pc == loop_commit.fallthrough;
  assign back[1] = hit[1] && loops[1].count > step[1];
  assign hit[0] = evaluate && loops[0].active && loops[0].end_pc == loop_commit.fallthrough &&
      !back[1];
  assign back[0] = hit[0] && loops[0].count > step[0];
  assign shared_back = back[1] && loops[0].active && loops[0].end_pc == loop_commit.fallthrough;

  always_comb begin
    if (back[1]) expect_pc = loops[1].start_pc;
    else if (back[0]) expect_pc = loops[0].start_pc;
    else expect_pc = loop_commit.fallthrough;
  end

  always_comb begin
    expect_mask = '1;
    for (int n = 0; n < LOOPS; n++) begin
      if (loops[n].active && loops[n].elem && loops[n].count < 32'd8 &&
          loop_commit.pc >= loops[n].start_pc && loop_commit.pc < loops[n].end_pc) begin
        expect_mask &= LANES'((32'd1 << loops[n].count) - 32'd1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Passes of a loop set up with a small count
  // --------------------------------------------------------------------------
  logic [LOOPS-1:0]             tracking;
  logic [LOOPS-1:0][PASS_W-1:0] passes;
  logic [LOOPS-1:0][PASS_W-1:0] passes_expected;

  always_ff @(posedge clk) begin
    for (int n = 0; n < LOOPS; n++) begin
      if (rst || write_any[n]) begin
        tracking[n] <= 1'b0;
        passes[n] <= '0;
        passes_expected[n] <= '0;
      end else if (setup_hit[n]) begin
        tracking[n] <= loop_commit.setup_count != '0 && loop_commit.setup_count <= PASS_COUNT_MAX;
        passes[n]   <= '0;
        if (loop_commit.setup_elem) begin
          passes_expected[n] <= PASS_W'((loop_commit.setup_count + 32'd7) >> 3);
        end else begin
          passes_expected[n] <= PASS_W'(loop_commit.setup_count);
        end
      end else if (tracking[n] && hit[n]) begin
        passes[n]   <= passes[n] + 1'b1;
        tracking[n] <= back[n];
      end
    end
  end

  // ==========================================================================
  // Properties, one per loop
  // ==========================================================================
  for (genvar n = 0; n < LOOPS; n++) begin : g_loop
    a_count_step :
    assert property (@(posedge clk) disable iff (rst)
        hit[n] && !write_count[n] |=>
        loops[n].count == ($past(
        back[n]
    ) ? $past(
        loops[n].count - step[n]
    ) : 32'd0))
    else $error("loop %0d count not stepped at its end", n);

    a_count_setup :
    assert property (@(posedge clk) disable iff (rst)
        setup_hit[n] && !write_count[n] |=> loops[n].count == $past(
        loop_commit.setup_count
    ))
    else $error("loop %0d count not taken from its setup", n);

    a_count_held :
    assert property (@(posedge clk) disable iff (rst)
        !hit[n] && !setup_hit[n] && !write_count[n] |=> $stable(
        loops[n].count
    ))
    else $error("loop %0d count changed outside its end, setup or a write", n);

    a_active_clears :
    assert property (@(posedge clk) disable iff (rst)
        hit[n] && !write_mode[n] |=> loops[n].active == $past(
        back[n]
    ))
    else $error("loop %0d active does not follow its loop-back", n);

    a_active_held :
    assert property (@(posedge clk) disable iff (rst)
        !hit[n] && !setup_hit[n] && !write_mode[n] |=> $stable(
        loops[n].active
    ))
    else $error("loop %0d active changed outside its end, setup or a write", n);

    a_passes_exact :
    assert property (@(posedge clk) disable iff (rst)
        tracking[n] && hit[n] |-> back[n] == (passes[n] + 1'b1 < passes_expected[n]))
    else $error("loop %0d fell through after %0d passes", n, passes[n] + 1'b1);
  end

  a_back_above_step :
  assert property (@(posedge clk) disable iff (rst)
      evaluate && loop_eval.next_pc != loop_commit.fallthrough |-> back[1] || back[0])
  else $error("loop-back with COUNT not above the step");

  a_next_pc :
  assert property (@(posedge clk) disable iff (rst) evaluate |-> loop_eval.next_pc == expect_pc)
  else $error("next PC %h after a commit, %h expected", loop_eval.next_pc, expect_pc);

  a_tail_mask :
  assert property (@(posedge clk) disable iff (rst) loop_eval.tail_mask == expect_mask)
  else $error("tail mask %h, %h expected", loop_eval.tail_mask, expect_mask);

  a_loop1_first :
  assert property (@(posedge clk) disable iff (rst) shared_back && !write_any[0] |=> $stable(
      loops[0]
  ))
  else $error("loop 0 evaluated while loop 1 went back on a shared end");

  // ==========================================================================
  // Exercise counts
  // ==========================================================================
  int unsigned count_back;
  int unsigned count_fall;
  int unsigned count_setup;
  int unsigned count_shared;
  int unsigned count_tail;
  int unsigned count_tracked;

  always_ff @(posedge clk) begin
    if (!rst) begin
      if (back != '0) count_back <= count_back + 1;
      if ((hit & ~back) != '0) count_fall <= count_fall + 1;
      if (setup_hit != '0) count_setup <= count_setup + 1;
      if (shared_back) count_shared <= count_shared + 1;
      if (expect_mask != '1 && loop_commit.valid) count_tail <= count_tail + 1;
      if ((tracking & hit & ~back) != '0) count_tracked <= count_tracked + 1;
    end
  end

  final begin
    $display("SVA-HITS cas_loop loop_back %0d", count_back);
    $display("SVA-HITS cas_loop fall_through %0d", count_fall);
    $display("SVA-HITS cas_loop setup %0d", count_setup);
    $display("SVA-HITS cas_loop shared_end_back %0d", count_shared);
    $display("SVA-HITS cas_loop tail_mask %0d", count_tail);
    $display("SVA-HITS cas_loop tracked_fall_through %0d", count_tracked);
  end

endmodule

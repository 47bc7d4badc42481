// ============================================================================
// cas_loop_prop.sv : loop counter sequencing proof harness
// ============================================================================
module cas_loop_prop
  import cas_pkg::*;
  import cas_fetch_pkg::*;
(
    input logic                         clk,
    input logic                         rst,
    input loop_commit_t                 loop_commit,
    input logic                         rb_req,
    input logic                         rb_we,
    input logic         [RB_ADDR_W-1:0] rb_addr,
    input logic         [         31:0] rb_wdata,
    input logic                         rb_priv,
    input logic                         rb_host,
    input logic                         rb_commit
);

  // Loops set up with a larger count are not followed pass by pass
  localparam logic [31:0] PASS_COUNT_MAX = 32'd64;
  localparam int PASS_W = 8;

  // ==========================================================================
  // Loop registers
  // ==========================================================================
  loop_eval_t loop_eval;
  loop_set_t  loops;
  logic       loop_sync;

  cas_regbus_if loop_rb ();

  assign loop_rb.req    = rb_req;
  assign loop_rb.we     = rb_we;
  assign loop_rb.addr   = rb_addr;
  assign loop_rb.wdata  = rb_wdata;
  assign loop_rb.priv   = rb_priv;
  assign loop_rb.host   = rb_host;
  assign loop_rb.commit = rb_commit;

  cas_loop u_loop (
      .clk        (clk),
      .rst        (rst),
      .loop_commit(loop_commit),
      .loop_eval  (loop_eval),
      .loops      (loops),
      .loop_sync  (loop_sync),
      .loop_rb    (loop_rb)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (rst);
  end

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

  assign rb_write = rb_req && rb_we && rb_commit && loop_rb.ready && !loop_rb.err;

  always_comb begin
    for (int n = 0; n < LOOPS; n++) begin
      step[n]        = loops[n].elem ? 32'd8 : 32'd1;
      setup_hit[n]   = loop_commit.valid && loop_commit.setup && loop_commit.setup_loop == 1'(n);
      write_any[n]   = rb_write && rb_addr[4] == 1'(n);
      write_count[n] = write_any[n] && rb_addr[3:2] == LOOP_COUNT[3:2];
      write_mode[n]  = write_any[n] && rb_addr[3:2] == LOOP_MODE[3:2];
    end
  end

  // Loop 1 first, and loop 0 only when loop 1 does not go back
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
  // Architectural model
  // --------------------------------------------------------------------------
  // Built from the setup, loop-back and register rules alone. Fields of the
  // register type that the rules do not name must stay zero. A register write
  // and a commit in one cycle are not ordered by the rules, and the model lets the
  // write decide the field it names.
  logic      [LOOPS-1:0][ADDR_W-1:0] model_start;
  logic      [LOOPS-1:0][ADDR_W-1:0] model_end;
  logic      [LOOPS-1:0][      31:0] model_count;
  logic      [LOOPS-1:0]             model_active;
  logic      [LOOPS-1:0]             model_elem;
  logic      [LOOPS-1:0]             model_hit;
  logic      [LOOPS-1:0]             model_back;
  logic      [LOOPS-1:0][      31:0] model_step;
  loop_set_t                         model;

  always_comb begin
    model = '0;
    for (int n = 0; n < LOOPS; n++) begin
      model[n].start_pc = model_start[n];
      model[n].end_pc   = model_end[n];
      model[n].count    = model_count[n];
      model[n].active   = model_active[n];
      model[n].elem     = model_elem[n];
      model_step[n]     = model_elem[n] ? 32'd8 : 32'd1;
    end
    model_hit[1] = evaluate && model_active[1] && model_end[1] == loop_commit.fallthrough;
    model_back[1] = model_hit[1] && model_count[1] > model_step[1];
    model_hit[0]  = evaluate && model_active[0] && model_end[0] == loop_commit.fallthrough &&
        !model_back[1];
    model_back[0] = model_hit[0] && model_count[0] > model_step[0];
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < LOOPS; n++) begin
      if (rst) begin
        model_start[n]  <= '0;
        model_end[n]    <= '0;
        model_count[n]  <= '0;
        model_active[n] <= 1'b0;
        model_elem[n]   <= 1'b0;
      end else begin
        if (setup_hit[n]) begin
          model_start[n]  <= loop_commit.fallthrough;
          model_end[n]    <= loop_commit.setup_end;
          model_count[n]  <= loop_commit.setup_count;
          model_active[n] <= loop_commit.setup_count != '0;
          model_elem[n]   <= loop_commit.setup_elem;
        end else if (model_hit[n]) begin
          model_count[n]  <= model_back[n] ? model_count[n] - model_step[n] : 32'd0;
          model_active[n] <= model_back[n];
        end
        if (write_any[n]) begin
          case (rb_addr[3:2])
            LOOP_START[3:2]: model_start[n] <= {rb_wdata[31:2], 2'b00};
            LOOP_END[3:2]:   model_end[n] <= {rb_wdata[31:2], 2'b00};
            LOOP_COUNT[3:2]: model_count[n] <= rb_wdata;
            default: begin
              model_active[n] <= rb_wdata[0];
              model_elem[n]   <= rb_wdata[1];
            end
          endcase
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Previous cycle
  // --------------------------------------------------------------------------
  logic                        rst_q;
  loop_set_t                   loops_q;
  logic      [LOOPS-1:0]       hit_q;
  logic      [LOOPS-1:0]       back_q;
  logic      [LOOPS-1:0]       setup_q;
  logic      [LOOPS-1:0]       write_any_q;
  logic      [LOOPS-1:0]       write_count_q;
  logic      [LOOPS-1:0]       write_mode_q;
  logic      [LOOPS-1:0][31:0] step_q;
  logic                        shared_back_q;

  always_ff @(posedge clk) begin
    rst_q         <= rst;
    loops_q       <= loops;
    hit_q         <= hit;
    back_q        <= back;
    setup_q       <= setup_hit;
    write_any_q   <= write_any;
    write_count_q <= write_count;
    write_mode_q  <= write_mode;
    step_q        <= step;
    shared_back_q <= shared_back;
  end

  // --------------------------------------------------------------------------
  // Passes of a loop set up with a small count
  // --------------------------------------------------------------------------
  logic [LOOPS-1:0]             tracking;
  logic [LOOPS-1:0][PASS_W-1:0] passes;
  logic [LOOPS-1:0][PASS_W-1:0] passes_expected;
  logic [LOOPS-1:0][      31:0] count_initial;
  logic [LOOPS-1:0]             elem_initial;

  always_ff @(posedge clk) begin
    for (int n = 0; n < LOOPS; n++) begin
      if (rst || write_any[n]) begin
        tracking[n] <= 1'b0;
      end else if (setup_hit[n]) begin
        tracking[n] <= loop_commit.setup_count != '0 && loop_commit.setup_count <= PASS_COUNT_MAX;
        passes[n] <= '0;
        count_initial[n] <= loop_commit.setup_count;
        elem_initial[n] <= loop_commit.setup_elem;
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
    a_count_source :
    assert property (@(posedge clk) first_q || rst_q || write_count_q[n] || setup_q[n] ||
        (hit_q[n] ? loops[n].count == (back_q[n] ? loops_q[n].count - step_q[n] : 32'd0) :
        loops[n].count == loops_q[n].count));

    a_active_clears :
    assert property (@(posedge clk) first_q || rst_q || write_mode_q[n] || setup_q[n] ||
        ((loops_q[n].active && !loops[n].active) == (hit_q[n] && !back_q[n])));

    a_active_sets :
    assert property (@(posedge clk) first_q || rst_q || write_mode_q[n] || setup_q[n] ||
        loops_q[n].active || !loops[n].active);

    a_passes_exact :
    assert property (@(posedge clk) rst || !tracking[n] || !hit[n] ||
        back[n] == (passes[n] + 1'b1 < passes_expected[n]));

    // Induction invariant of the pass count
    a_passes_count :
    assert property (@(posedge clk) rst || !tracking[n] || (loops[n].active &&
        loops[n].elem == elem_initial[n] && count_initial[n] != '0 &&
        count_initial[n] <= PASS_COUNT_MAX && passes[n] < passes_expected[n] &&
        passes_expected[n] == (elem_initial[n] ? PASS_W'((count_initial[n] + 32'd7) >> 3) :
        PASS_W'(count_initial[n])) &&
        loops[n].count == count_initial[n] - (elem_initial[n] ? 32'(passes[n]) << 3 :
        32'(passes[n]))));
  end

  // Immediate, so that induction may assume it in the state the clocked
  // properties sample
  always_comb begin
    if (!first_q && !rst) a_state_model : assert (loops == model);
  end

  // back[n] holds only when COUNT is above the step
  a_back_above_step :
  assert property (@(posedge clk) rst || !evaluate ||
      loop_eval.next_pc == loop_commit.fallthrough || back[1] || back[0]);

  a_next_pc :
  assert property (@(posedge clk) rst || !evaluate || loop_eval.next_pc == expect_pc);

  a_tail_mask :
  assert property (@(posedge clk) rst || loop_eval.tail_mask == expect_mask);

  a_loop1_first :
  assert property (@(posedge clk) first_q || rst_q || !shared_back_q || write_any_q[0] ||
      loops[0] == loops_q[0]);

endmodule

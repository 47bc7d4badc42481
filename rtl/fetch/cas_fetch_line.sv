// ============================================================================
// cas_fetch_line.sv : line fetcher, F1 and F2 stages
// ============================================================================
module cas_fetch_line
  import cas_pkg::*;
  import cas_fetch_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst,
    input  logic                                                   redirect,
    input  logic                [     ADDR_W-1:0]                  redirect_pc,
    input  logic                                                   redirect_halt,
    input  loop_set_t                                              arch_loops,
    input  loop_count_t                                            loop_count,
    input  logic                                                   park,
    input  logic                                                   restart,
    input  logic                [     ADDR_W-1:0]                  restart_pc,
    input  logic                                                   restart_suppress,
    input  loop_set_t                                              restart_loops,
    input  logic                                                   setup_valid,
    input  logic                                                   setup_loop,
    input  loop_reg_t                                              setup_reg,
    input  logic                [QUEUE_CNT_W-1:0]                  queue_count,
    output logic                                                   fetch_req,
    output logic                [ LINE_NUM_W-1:0]                  fetch_line,
    output logic                                                   fetch_window,
    input  logic                                                   fetch_gnt,
    input  logic                [            1:0][ITCM_LINE_W-1:0] fetch_data,
    input  logic                                                   priv,
    input  logic                [   DOMAIN_W-1:0]                  domain,
           cas_mpu_if.requester                                    mpu,
    output logic                [            1:0]                  push_valid,
    output fq_entry_t           [            1:0]                  push_entry
);

  localparam logic [ADDR_W-1:0] ONE_LINE = ADDR_W'(LINE_BYTES);
  localparam logic [ADDR_W-1:0] TWO_LINES = ADDR_W'(2 * LINE_BYTES);

  // --------------------------------------------------------------------------
  // F1 state
  // --------------------------------------------------------------------------
  logic                         active;
  logic         [   ADDR_W-1:0] pc;
  logic                         window;
  logic                         suppress;
  logic                         reload;
  loop_set_t                    loops_q;

  // --------------------------------------------------------------------------
  // F2 state
  // --------------------------------------------------------------------------
  logic                         f2_valid;
  logic         [   ADDR_W-1:0] f2_pc;
  logic                         f2_window;
  logic                         f2_second;
  logic         [SYL_CNT_W-1:0] f2_last0;
  logic         [SYL_CNT_W-1:0] f2_last1;
  logic                         f2_outside0;
  logic                         f2_outside1;
  logic                         f2_allow;
  logic                         f2_suppress;
  loop_set_t                    f2_loops;
  logic                         f2_retry;

  // --------------------------------------------------------------------------
  // F1 range and loop-back
  // --------------------------------------------------------------------------
  loop_set_t                    loops_eff;
  loop_result_t                 back;
  logic         [   ADDR_W-1:0] line_base;
  logic         [   ADDR_W-1:0] range_end;
  logic         [   ADDR_W-1:0] cut_offset;
  logic                         cut_first;
  logic                         second;
  logic         [SYL_CNT_W-1:0] last0;
  logic         [SYL_CNT_W-1:0] last1;
  logic         [QUEUE_CNT_W:0] f2_entries;
  logic         [QUEUE_CNT_W:0] need;
  logic                         credit;
  logic                         fetch_go;
  logic                         wait_count;

  assign loops_eff = reload ? arch_loops : loops_q;
  assign line_base = {pc[ADDR_W-1:5], 5'b0};
  assign range_end = line_base + (window ? TWO_LINES : ONE_LINE);

  always_comb begin
    if (suppress) begin
      back         = '0;
      back.loops   = loops_eff;
      back.next_pc = range_end;
      back.cut_pc  = range_end;
    end else begin
      back = loop_back_range(loops_eff, pc, range_end);
    end
  end

  assign cut_offset = back.cut_pc - line_base;
  assign cut_first  = back.back && cut_offset <= ONE_LINE;
  assign second     = window && !cut_first;

  always_comb begin
    last0 = SYL_CNT_W'(LINE_SYL);
    last1 = SYL_CNT_W'(LINE_SYL);
    if (back.back && cut_first) begin
      last0 = cut_offset[SYL_CNT_W+1:2];
    end else if (back.back) begin
      last1 = SYL_CNT_W'(cut_offset[SYL_CNT_W+1:2] - SYL_CNT_W'(LINE_SYL));
    end
  end

  assign f2_entries = f2_valid ? (f2_second ? (QUEUE_CNT_W + 1)'(2) : (QUEUE_CNT_W + 1)'(1)) : '0;
  assign need = window ? (QUEUE_CNT_W + 1)'(2) : (QUEUE_CNT_W + 1)'(1);
  assign credit = (QUEUE_CNT_W + 1)'(queue_count) + f2_entries + need <= (QUEUE_CNT_W + 1)'(QUEUE_DEPTH);

  // The fetcher stops at the END of a loop that has gone back PENDING_BACKS times on a pending
  // count, so that it overruns a loop of few trips by few lines
  always_comb begin
    wait_count = 1'b0;
    for (int n = 0; n < LOOPS; n++) begin
      if (!suppress && loops_eff[n].active && loops_eff[n].pending &&
          loops_eff[n].count >= 32'(PENDING_BACKS) * loop_step(
              loops_eff[n].elem
          ) && loops_eff[n].end_pc > pc && loops_eff[n].end_pc <= range_end) begin
        wait_count = 1'b1;
      end
    end
  end

  assign fetch_req = active && credit && !f2_retry && !restart && !redirect && !park && !wait_count;
  assign fetch_line = pc[ITCM_ADDR_W-1:5];
  assign fetch_window = window;
  assign fetch_go = fetch_req && fetch_gnt;

  // --------------------------------------------------------------------------
  // Execute lookup
  // --------------------------------------------------------------------------
  assign mpu.valid = active && credit;
  assign mpu.addr_first = pc;
  assign mpu.addr_last = range_end - ADDR_W'(1);
  assign mpu.access = MPU_EXEC;
  assign mpu.priv = priv;
  assign mpu.domain = domain;

  // --------------------------------------------------------------------------
  // F1 update
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      active   <= 1'b0;
      pc       <= ITCM_BASE;
      window   <= 1'b1;
      suppress <= 1'b0;
      reload   <= 1'b0;
      loops_q  <= '0;
    end else if (redirect) begin
      active   <= !redirect_halt;
      pc       <= {redirect_pc[ADDR_W-1:2], 2'b00};
      window   <= 1'b1;
      suppress <= 1'b0;
      reload   <= 1'b1;
    end else if (park) begin
      active   <= 1'b0;
      suppress <= 1'b0;
      reload   <= 1'b0;
    end else if (restart) begin
      active   <= 1'b1;
      pc       <= restart_pc;
      window   <= 1'b1;
      suppress <= restart_suppress;
      reload   <= 1'b0;
      loops_q  <= loop_resolve(restart_loops, restart_loops, loop_count, 1'b1);
    end else if (f2_retry) begin
      pc       <= f2_pc;
      window   <= 1'b0;
      suppress <= f2_suppress;
      reload   <= 1'b0;
      loops_q  <= loop_resolve(f2_loops, f2_loops, loop_count, 1'b1);
    end else begin
      reload  <= 1'b0;
      loops_q <= loop_resolve(loops_eff, loops_eff, loop_count, 1'b1);
      if (fetch_go) begin
        pc       <= back.back ? back.next_pc : range_end;
        window   <= back.back;
        suppress <= 1'b0;
        loops_q  <= loop_resolve(loops_eff, back.loops, loop_count, 1'b1);
      end
      if (setup_valid) begin
        loops_q[setup_loop] <= setup_reg;
      end
    end
  end

  // --------------------------------------------------------------------------
  // F2 stage
  // --------------------------------------------------------------------------
  logic outside0;
  logic outside1;
  logic [ADDR_W-1:0] next_line;

  assign outside0  = pc[ADDR_W-1:ITCM_ADDR_W] != ITCM_BASE[ADDR_W-1:ITCM_ADDR_W];
  assign next_line = line_base + ONE_LINE;
  assign outside1  = next_line[ADDR_W-1:ITCM_ADDR_W] != ITCM_BASE[ADDR_W-1:ITCM_ADDR_W];

  logic unused_bits;
  assign unused_bits = ^{next_line[ITCM_ADDR_W-1:0], redirect_pc[1:0]};

  always_ff @(posedge clk) begin
    if (rst) begin
      f2_valid <= 1'b0;
    end else begin
      f2_valid <= fetch_go;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_go) begin
      f2_pc       <= pc;
      f2_window   <= window;
      f2_second   <= second;
      f2_last0    <= last0;
      f2_last1    <= last1;
      f2_outside0 <= outside0;
      f2_outside1 <= outside1;
      f2_allow    <= mpu.allow;
      f2_suppress <= suppress;
      f2_loops    <= loop_resolve(loops_eff, loops_eff, loop_count, 1'b1);
    end
  end

  // A denied window may still hold an allowed first line, so it is fetched again line by line
  assign f2_retry = f2_valid && f2_window && !f2_allow;

  always_comb begin
    push_valid[0]       = f2_valid && !f2_retry;
    push_valid[1]       = f2_valid && !f2_retry && f2_second;
    push_entry[0].line  = f2_pc[ADDR_W-1:5];
    push_entry[0].first = f2_pc[4:2];
    push_entry[0].last  = f2_last0;
    push_entry[0].fault = f2_outside0 || !f2_allow;
    push_entry[0].data  = push_entry[0].fault ? '0 : fetch_data[0];
    push_entry[1].line  = f2_pc[ADDR_W-1:5] + LINE_ADDR_W'(1);
    push_entry[1].first = '0;
    push_entry[1].last  = f2_last1;
    push_entry[1].fault = f2_outside1 || !f2_allow;
    push_entry[1].data  = push_entry[1].fault ? '0 : fetch_data[1];
  end

endmodule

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
    input  logic                                                   restart_aligned,
    input  loop_set_t                                              restart_loops,
    input  logic                [      LOOPS-1:0]                  restart_moved,
    input  loop_set_t                                              restart_base,
    input  logic                                                   setup_valid,
    input  logic                                                   setup_loop,
    input  loop_reg_t                                              setup_reg,
    input  logic                [QUEUE_CNT_W-1:0]                  queue_count,
    output logic                                                   fetch_req,
    output logic                [ LINE_NUM_W-1:0]                  fetch_line,
    output logic                                                   fetch_window,
    input  logic                                                   fetch_gnt,
    input  logic                [            1:0][ITCM_LINE_W-1:0] fetch_data,
    output logic                [LINE_ADDR_W-1:0]                  fetch_pc_line,
    input  logic                                                   cache_hold,
    input  logic                [            1:0]                  cache_cached,
    input  logic                [            1:0]                  cache_miss,
    input  logic                [            1:0]                  cache_error,
    input  logic                                                   pf_look,
    input  logic                [     ADDR_W-1:0]                  pf_addr,
    output logic                                                   look_allow,
    output logic                                                   f2_wait,
    output logic                [            1:0]                  f2_wait_lines,
    input  logic                                                   priv,
    input  logic                [   DOMAIN_W-1:0]                  domain,
           cas_mpu_if.requester                                    mpu,
    output logic                [            1:0]                  push_valid,
    output fq_entry_t           [            1:0]                  push_entry,
    output logic                                                   zero_jump,
    output logic                [     ADDR_W-1:0]                  zero_from,
    output logic                [     ADDR_W-1:0]                  zero_to
);

  localparam logic [ADDR_W-1:0] ONE_LINE = ADDR_W'(LINE_BYTES);
  localparam logic [ADDR_W-1:0] TWO_LINES = ADDR_W'(2 * LINE_BYTES);
  localparam int OFFSET_W = 7;

  // --------------------------------------------------------------------------
  // F1 state
  // --------------------------------------------------------------------------
  logic                         active;
  logic         [   ADDR_W-1:0] pc;
  logic                         window;
  logic                         suppress;
  logic                         reload;
  logic                         target;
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
  logic                         f2_target;
  logic                         f2_skip;
  logic                         f2_held;
  logic         [   ADDR_W-1:0] f2_base;
  logic         [   ADDR_W-1:0] pushed_end;

  // --------------------------------------------------------------------------
  // Corrections one cycle late
  // --------------------------------------------------------------------------
  logic                         setup_q;
  logic                         setup_loop_q;
  loop_reg_t                    setup_reg_q;
  logic                         redo;
  logic         [   ADDR_W-1:0] redo_start;
  loop_set_t                    redo_loops;
  logic                         zero_go;
  logic         [   ADDR_W-1:0] zero_end;

  // --------------------------------------------------------------------------
  // F1 range and loop-back
  // --------------------------------------------------------------------------
  loop_set_t                    loops_eff;
  loop_result_t                 back;
  logic         [   ADDR_W-1:0] line_base;
  logic         [   ADDR_W-1:0] range_end;
  logic         [ OFFSET_W-1:0] cut_offset;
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

  // A count forwarded for a loop set up in AL in this cycle, or set up in the last cycle and
  // applied now, belongs to an older setup of that loop. A setup from AL overwrites that loop
  // after the own updates of F1, so only the restart state needs the late setup term.
  loop_count_t count_fwd;
  loop_count_t count_restart;

  always_comb begin
    count_fwd = loop_count;
    if (redo && setup_loop_q == loop_count.loop) begin
      count_fwd.valid = 1'b0;
    end
    count_restart = count_fwd;
    if (setup_valid && setup_loop == loop_count.loop) begin
      count_restart.valid = 1'b0;
    end
  end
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

  // A cut lies after pc and at most two lines past line_base, so its offset fits in seven bits
  assign cut_offset = back.cut_pc[OFFSET_W-1:0] - line_base[OFFSET_W-1:0];
  assign cut_first  = back.back && cut_offset <= OFFSET_W'(LINE_BYTES);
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

  assign f2_entries = f2_held ? (f2_second ? (QUEUE_CNT_W + 1)'(2) : (QUEUE_CNT_W + 1)'(1)) : '0;
  assign need = window ? (QUEUE_CNT_W + 1)'(2) : (QUEUE_CNT_W + 1)'(1);
  assign credit = (QUEUE_CNT_W + 1)'(queue_count) + f2_entries + need <= (QUEUE_CNT_W + 1)'(QUEUE_DEPTH);

  // The fetcher stops at the END of a loop that has gone back PENDING_BACKS times on a pending
  // count, so that it overruns a loop of few trips by few lines
  localparam logic [31:0] WAIT_TRIPS = 32'(PENDING_BACKS) * STEP_TRIP;
  localparam logic [31:0] WAIT_ELEMENTS = 32'(PENDING_BACKS) * STEP_ELEMENT;

  always_comb begin
    wait_count = 1'b0;
    for (int n = 0; n < LOOPS; n++) begin
      logic spent;
      spent = loops_eff[n].elem ? loops_eff[n].count >= WAIT_ELEMENTS :
          loops_eff[n].count >= WAIT_TRIPS;
      if (!suppress && loops_eff[n].active && loops_eff[n].pending && spent &&
          loops_eff[n].end_pc > pc && loops_eff[n].end_pc <= range_end) begin
        wait_count = 1'b1;
      end
    end
  end

  // The ITCM is read on the terms known early in the cycle. A restart, redirect or park arrives
  // late from AL or commit, so it drops the read at F2 and stays off the macro and host grant paths.
  assign fetch_req = active && credit && !f2_retry && !wait_count && !cache_hold;
  assign fetch_line = pc[ITCM_ADDR_W-1:5];
  assign fetch_pc_line = pc[ADDR_W-1:5];
  assign fetch_window = window;
  assign fetch_go = fetch_gnt && !restart && !redirect && !park;

  // --------------------------------------------------------------------------
  // Execute lookup
  // --------------------------------------------------------------------------
  // The cache's prefetch takes the port in a cycle in which F1 reads nothing
  assign mpu.valid = (active && credit) || pf_look;
  assign mpu.addr_first = pf_look ? pf_addr : pc;
  assign mpu.addr_last = pf_look ? pf_addr + ONE_LINE - ADDR_W'(1) : range_end - ADDR_W'(1);
  assign look_allow = mpu.allow;
  assign mpu.window = 1'b0;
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
      target   <= 1'b1;
      loops_q  <= '0;
    end else if (redirect) begin
      active   <= !redirect_halt;
      pc       <= {redirect_pc[ADDR_W-1:2], 2'b00};
      window   <= 1'b1;
      suppress <= 1'b0;
      reload   <= 1'b1;
      target   <= 1'b1;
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
      target   <= restart_aligned;
      loops_q  <= loop_resolve(restart_base, restart_loops, restart_moved, count_restart, 1'b1);
    end else begin
      reload <= 1'b0;
      if (f2_retry) begin
        pc       <= f2_pc;
        window   <= f2_allow && f2_window;
        suppress <= f2_suppress;
        target   <= f2_target;
        loops_q  <= loop_resolve(f2_loops, f2_loops, '0, count_fwd, 1'b1);
      end else if (redo) begin
        pc       <= redo_start;
        window   <= 1'b1;
        suppress <= 1'b0;
        target   <= 1'b1;
        loops_q  <= loop_resolve(f2_loops, redo_loops, '0, count_fwd, 1'b1);
      end else if (zero_go) begin
        pc       <= zero_end;
        window   <= 1'b1;
        suppress <= 1'b0;
        target   <= 1'b1;
        loops_q  <= loop_resolve(f2_loops, f2_loops, '0, count_fwd, 1'b1);
      end else if (fetch_gnt) begin
        // No restart, redirect or park gets here, so the grant alone means the read went out
        pc       <= back.back ? back.next_pc : range_end;
        window   <= back.back;
        suppress <= 1'b0;
        target   <= back.back;
        loops_q  <= loop_resolve(loops_eff, back.loops, back.moved, count_fwd, 1'b1);
      end else begin
        loops_q <= loop_resolve(loops_eff, loops_eff, '0, count_fwd, 1'b1);
      end
      if (setup_valid) begin
        loops_q[setup_loop] <= setup_reg;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Setup in AL while F1 read its END
  // --------------------------------------------------------------------------
  // AL emits a setup in the cycle F1 may read the window that holds its END, which F1 then takes
  // without the loop. The setup is applied one cycle later instead of on the path from AL: the
  // window is cut at END in F2, the read behind it is dropped, and F1 reads the loop start with
  // the first loop-back taken.
  always_ff @(posedge clk) begin
    if (rst) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= setup_valid && fetch_go;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_valid) begin
      setup_loop_q <= setup_loop;
      setup_reg_q  <= setup_reg;
    end
  end

  always_comb begin
    logic back_new;
    redo_loops = f2_loops;
    redo_loops[setup_loop_q] = loop_advance(setup_reg_q, back_new);
    redo_start = setup_reg_q.start_pc;
    redo = setup_q && f2_held && !f2_suppress && setup_reg_q.active && back_new &&
        setup_reg_q.end_pc > f2_pc && setup_reg_q.end_pc <= pushed_end;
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
      f2_valid <= fetch_go && !redo && !zero_go;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_gnt) begin
      f2_pc       <= pc;
      f2_window   <= window;
      f2_second   <= second;
      f2_last0    <= last0;
      f2_last1    <= last1;
      f2_outside0 <= outside0;
      f2_outside1 <= outside1;
      f2_allow    <= mpu.allow;
      f2_suppress <= suppress;
      f2_target   <= target;
      f2_skip     <= back.skip;
      f2_loops    <= loop_resolve(loops_eff, loops_eff, '0, count_fwd, 1'b1);
      if (setup_valid) begin
        f2_loops[setup_loop] <= setup_reg;
      end
    end
  end

  // A denied window may still hold an allowed first line, so it is fetched again line by line.
  // A window with a needed line missing in the cache is read again once the cache lets F1 go.
  logic f2_miss;

  assign f2_miss  = f2_valid && f2_allow && (cache_miss[0] || (f2_second && cache_miss[1]));
  assign f2_retry = f2_valid && ((f2_window && !f2_allow) || f2_miss);
  assign f2_held  = f2_valid && !f2_retry;
  assign f2_wait  = f2_miss;
  assign f2_wait_lines = {f2_second && cache_miss[1], cache_miss[0]};

  // The cut at the END of a loop applied one cycle late
  logic [ADDR_W-1:0] redo_offset;
  logic              redo_first;

  assign redo_offset = setup_reg_q.end_pc - f2_base;
  assign redo_first  = redo_offset <= ONE_LINE;

  always_comb begin
    push_valid[0] = f2_held;
    push_valid[1] = f2_held && f2_second && !(redo && redo_first);
    push_entry[0].line = f2_pc[ADDR_W-1:5];
    push_entry[0].first = f2_pc[4:2];
    push_entry[0].last = (redo && redo_first) ? redo_offset[SYL_CNT_W+1:2] : f2_last0;
    push_entry[0].fault = (f2_outside0 && !cache_cached[0]) || !f2_allow;
    push_entry[0].error = cache_error[0];
    push_entry[0].data = (push_entry[0].fault || push_entry[0].error) ? '0 : fetch_data[0];
    push_entry[1].line = f2_pc[ADDR_W-1:5] + LINE_ADDR_W'(1);
    push_entry[1].first = '0;
    push_entry[1].last  = (redo && !redo_first) ?
        SYL_CNT_W'(redo_offset[SYL_CNT_W+1:2] - SYL_CNT_W'(LINE_SYL)) : f2_last1;
    push_entry[1].fault = (f2_outside1 && !cache_cached[1]) || !f2_allow;
    push_entry[1].error = cache_error[1];
    push_entry[1].data = (push_entry[1].fault || push_entry[1].error) ? '0 : fetch_data[1];
  end

  // --------------------------------------------------------------------------
  // Loops of no trips, seen in F2
  // --------------------------------------------------------------------------
  // A LOOPI of count 0 in the arriving window sends the fetcher on to its END at once, so that
  // END is read before AL reaches the setup. The read issued in this cycle is dropped, and AL
  // drops what the queue holds after the setup bundle. Only a setup bundle that starts and stops
  // inside the window is taken, and only when END lies past the window, because AL skips to an
  // END that is already queued by itself.
  localparam int WIN_SYL = 2 * LINE_SYL;
  localparam int WIN_IDX_W = SYL_IDX_W + 1;

  localparam int POS_W = WIN_IDX_W + 3;
  localparam int END10_W = 10;

  logic        [WIN_SYL-1:0][  SYL_W-1:0] win_syl;
  logic        [WIN_SYL-1:0]              win_stop;
  logic        [WIN_SYL-1:0]              win_zero;
  logic        [WIN_SYL-1:0][END10_W-1:0] win_end10;
  logic                                   zero_found;
  logic signed [  POS_W-1:0]              zero_start;
  logic signed [  POS_W-1:0]              zero_stop;
  logic        [END10_W-1:0]              zero_end10;
  logic        [ ADDR_W-1:0]              zero_fallthrough;

  // Open bundle at the end of the last window pushed, which runs on into a sequential window
  logic                                   carry_known;
  logic        [        2:0]              carry_run;
  logic                                   carry_seen;
  logic        [END10_W-1:0]              carry_end10;
  logic                                   next_known;
  logic        [        2:0]              next_run;
  logic                                   next_seen;
  logic        [END10_W-1:0]              next_end10;

  always_comb begin
    for (int w = 0; w < WIN_SYL; w++) begin
      logic valid;
      if (w < LINE_SYL) begin
        win_syl[w] = fetch_data[0][w*SYL_W+:SYL_W];
        valid = WIN_IDX_W'(w) >= WIN_IDX_W'(f2_pc[4:2]) && SYL_CNT_W'(w) < f2_last0 &&
            !push_entry[0].fault && !push_entry[0].error;
      end else begin
        win_syl[w] = fetch_data[1][(w-LINE_SYL)*SYL_W+:SYL_W];
        valid = f2_second && SYL_CNT_W'(w - LINE_SYL) < f2_last1 && !push_entry[1].fault &&
            !push_entry[1].error;
      end
      win_stop[w] = valid && win_syl[w][STOP_BIT];
      win_zero[w] = valid && syl_class_e'(win_syl[w][30:28]) == CLS_S &&
          win_syl[w][27:22] == S_LOOPI && win_syl[w][19:10] == '0;
      win_end10[w] = win_syl[w][END10_W-1:0];
    end
  end

  // Bundle boundaries follow the stop bits from a known bundle start, as in AL, each position
  // looking for its own last stop before and first stop after. A run of more than five
  // syllables leaves the start unknown. A setup whose END falls inside the window is passed
  // over, because AL skips to that END.
  logic signed [POS_W-1:0] pos_first;
  logic signed [POS_W-1:0] pos_end;
  logic signed [POS_W-1:0] carry_start;
  logic                    start_known;

  assign pos_first   = POS_W'(f2_pc[4:2]);
  assign pos_end     = f2_second ? POS_W'(LINE_SYL) + POS_W'(f2_last1) : POS_W'(f2_last0);
  assign start_known = f2_target || carry_known;
  assign carry_start = f2_target ? pos_first : pos_first - POS_W'(carry_run);

  always_comb begin
    logic                    has_prev;
    logic                    has_next;
    logic signed [POS_W-1:0] prev_stop;
    logic signed [POS_W-1:0] next_stop;
    logic signed [POS_W-1:0] start;
    logic                    any_stop;
    logic signed [POS_W-1:0] last_stop;
    logic signed [POS_W-1:0] open_start;
    zero_found = 1'b0;
    zero_start = '0;
    zero_stop  = '0;
    zero_end10 = '0;

    // First setup that starts in the window
    for (int w = WIN_SYL - 1; w >= 0; w--) begin
      has_prev  = 1'b0;
      prev_stop = '0;
      for (int p = 0; p < w; p++) begin
        if (win_stop[p]) begin
          has_prev  = 1'b1;
          prev_stop = POS_W'(p);
        end
      end
      has_next  = 1'b0;
      next_stop = '0;
      for (int p = WIN_SYL - 1; p >= w; p--) begin
        if (win_stop[p]) begin
          has_next  = 1'b1;
          next_stop = POS_W'(p);
        end
      end
      start = has_prev ? prev_stop + POS_W'(1) : carry_start;
      if (win_zero[w] && (has_prev || start_known) && has_next &&
          next_stop - start < POS_W'(MAX_SYL) && start + POS_W'(win_end10[w]) > pos_end &&
          !(carry_seen && !f2_target && !has_prev)) begin
        zero_found = 1'b1;
        zero_start = start;
        zero_stop  = next_stop;
        zero_end10 = win_end10[w];
      end
    end
    // A setup carried in from the last window comes first, and stops at the first stop here
    has_next  = 1'b0;
    next_stop = '0;
    for (int p = WIN_SYL - 1; p >= 0; p--) begin
      if (win_stop[p]) begin
        has_next  = 1'b1;
        next_stop = POS_W'(p);
      end
    end
    if (!f2_target && carry_seen && carry_known && has_next &&
        next_stop - carry_start < POS_W'(MAX_SYL) &&
        carry_start + POS_W'(carry_end10) > pos_end) begin
      zero_found = 1'b1;
      zero_start = carry_start;
      zero_stop  = next_stop;
      zero_end10 = carry_end10;
    end

    // Open bundle at the window end, carried to the next window
    any_stop  = 1'b0;
    last_stop = '0;
    for (int p = 0; p < WIN_SYL; p++) begin
      if (win_stop[p]) begin
        any_stop  = 1'b1;
        last_stop = POS_W'(p);
      end
    end
    open_start = any_stop ? last_stop + POS_W'(1) : carry_start;
    next_known = (any_stop || start_known) && pos_end - open_start < POS_W'(MAX_SYL);
    next_run   = 3'(pos_end - open_start);
    next_seen  = !any_stop && !f2_target && carry_seen;
    next_end10 = carry_end10;
    for (int w = WIN_SYL - 1; w >= 0; w--) begin
      if (win_zero[w] && (!any_stop || POS_W'(w) > last_stop)) begin
        next_seen  = 1'b1;
        next_end10 = win_end10[w];
      end
    end
  end

  logic signed [POS_W+1:0] zero_reach;

  assign zero_reach = (POS_W + 2)'(zero_start) + (POS_W + 2)'($signed({1'b0, zero_end10}));

  assign f2_base = {f2_pc[ADDR_W-1:5], 5'b0};
  assign pushed_end = f2_second ? f2_base + ONE_LINE + ADDR_W'({f2_last1, 2'b00}) :
      f2_base + ADDR_W'({f2_last0, 2'b00});
  assign zero_end = f2_base + (ADDR_W'(zero_reach) <<< 2);
  assign zero_fallthrough = f2_base + ADDR_W'({zero_stop[WIN_IDX_W-1:0], 2'b00}) + ADDR_W'(4);

  // A window the fetcher cut at a skip already ends at the setup bundle
  assign zero_go = f2_held && !redo && !f2_skip && zero_found &&
      zero_reach > (POS_W + 2)'(zero_stop) + (POS_W + 2)'(1);

  always_ff @(posedge clk) begin
    if (rst) begin
      carry_known <= 1'b0;
      carry_run   <= '0;
      carry_seen  <= 1'b0;
    end else if (push_valid[0]) begin
      carry_known <= next_known && !zero_found;
      carry_run   <= next_run;
      carry_seen  <= next_seen && !zero_found;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid[0]) begin
      carry_end10 <= next_end10;
    end
  end

  // Transfer the fetcher took for a loop of no trips
  always_comb begin
    zero_jump = 1'b0;
    zero_from = back.cut_pc;
    zero_to   = back.next_pc;
    if (zero_go) begin
      zero_jump = 1'b1;
      zero_from = zero_fallthrough;
      zero_to   = zero_end;
    end else if (fetch_gnt && back.skip && !redo) begin
      // A skip on a read that AL cancels is cleared there by the same restart, redirect or park
      zero_jump = 1'b1;
    end
  end

endmodule

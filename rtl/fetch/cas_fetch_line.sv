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
    output fq_entry_t           [            1:0]                  push_entry,
    output logic                                                   zero_jump,
    output logic                [     ADDR_W-1:0]                  zero_from,
    output logic                [     ADDR_W-1:0]                  zero_to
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
  logic                         zero_go;
  logic         [   ADDR_W-1:0] zero_end;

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

  // A loop set up in AL in this cycle already applies to the window read now, which may hold its
  // END. A count forwarded for the same loop in this cycle belongs to an older setup.
  loop_set_t   loops_known;
  loop_set_t   retry_loops;
  loop_count_t count_fwd;

  always_comb begin
    loops_known = loops_eff;
    retry_loops = f2_loops;
    count_fwd   = loop_count;
    if (setup_valid) begin
      loops_known[setup_loop] = setup_reg;
      retry_loops[setup_loop] = setup_reg;
      if (setup_loop == loop_count.loop) begin
        count_fwd.valid = 1'b0;
      end
    end
  end
  assign line_base = {pc[ADDR_W-1:5], 5'b0};
  assign range_end = line_base + (window ? TWO_LINES : ONE_LINE);

  always_comb begin
    if (suppress) begin
      back         = '0;
      back.loops   = loops_known;
      back.next_pc = range_end;
      back.cut_pc  = range_end;
    end else begin
      back = loop_back_range(loops_known, pc, range_end);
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
      loops_q  <= loop_resolve(restart_loops, restart_loops, loop_count, 1'b1);
    end else if (f2_retry) begin
      pc       <= f2_pc;
      window   <= 1'b0;
      suppress <= f2_suppress;
      reload   <= 1'b0;
      target   <= f2_target;
      loops_q  <= loop_resolve(retry_loops, retry_loops, count_fwd, 1'b1);
    end else if (zero_go) begin
      pc       <= zero_end;
      window   <= 1'b1;
      suppress <= 1'b0;
      reload   <= 1'b0;
      target   <= 1'b1;
      loops_q  <= loop_resolve(retry_loops, retry_loops, count_fwd, 1'b1);
    end else begin
      reload  <= 1'b0;
      loops_q <= loop_resolve(loops_known, loops_known, count_fwd, 1'b1);
      if (fetch_go) begin
        pc       <= back.back ? back.next_pc : range_end;
        window   <= back.back;
        suppress <= 1'b0;
        target   <= back.back;
        loops_q  <= loop_resolve(loops_known, back.loops, count_fwd, 1'b1);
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
      f2_valid <= fetch_go && !zero_go;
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
      f2_target   <= target;
      f2_skip     <= back.skip;
      f2_loops    <= loop_resolve(loops_known, loops_known, count_fwd, 1'b1);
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

  logic [  WIN_SYL-1:0][SYL_W-1:0] win_syl;
  logic [  WIN_SYL-1:0]            win_valid;
  logic [  WIN_SYL-1:0]            win_stop;
  logic [  WIN_SYL-1:0]            win_zero;
  logic                            zero_found;
  logic [   ADDR_W-1:0]            zero_bundle;
  logic [WIN_IDX_W-1:0]            zero_stop;
  logic [    SYL_W-1:0]            zero_word;
  logic [   ADDR_W-1:0]            f2_base;
  logic [   ADDR_W-1:0]            pushed_end;
  logic [   ADDR_W-1:0]            zero_fallthrough;

  // Scan state at the end of the last window pushed, for a bundle that runs on into the next one
  logic                            carry_known;
  logic [          2:0]            carry_run;
  logic                            carry_seen;
  logic [   ADDR_W-1:0]            carry_bundle;
  logic [    SYL_W-1:0]            carry_word;
  logic                            scan_known;
  logic [          2:0]            scan_run;
  logic                            scan_seen;

  always_comb begin
    for (int w = 0; w < WIN_SYL; w++) begin
      if (w < LINE_SYL) begin
        win_syl[w] = fetch_data[0][w*SYL_W+:SYL_W];
        win_valid[w] = WIN_IDX_W'(w) >= WIN_IDX_W'(f2_pc[4:2]) &&
            SYL_CNT_W'(w) < f2_last0 && !push_entry[0].fault;
      end else begin
        win_syl[w]   = fetch_data[1][(w-LINE_SYL)*SYL_W+:SYL_W];
        win_valid[w] = f2_second && SYL_CNT_W'(w - LINE_SYL) < f2_last1 && !push_entry[1].fault;
      end
      win_stop[w] = win_syl[w][STOP_BIT];
      win_zero[w] = syl_class_e'(win_syl[w][30:28]) == CLS_S && win_syl[w][27:22] == S_LOOPI &&
          win_syl[w][19:10] == '0;
    end
  end

  // Bundle boundaries follow the stop bits from a known bundle start, as in AL. The run counts
  // the syllables of the open bundle, which closes after five without a stop bit.
  // A setup whose END falls inside the window is passed over, because AL skips to that END.
  logic [WIN_IDX_W:0] win_end;

  assign win_end = f2_second ? (WIN_IDX_W + 1)'(LINE_SYL) + (WIN_IDX_W + 1)'(f2_last1) :
      (WIN_IDX_W + 1)'(f2_last0);

  logic signed [WIN_IDX_W+1:0] zero_index;
  logic                        zero_here;

  always_comb begin
    logic done;
    zero_found = 1'b0;
    zero_stop  = '0;
    zero_here  = 1'b0;
    zero_index = '0;
    zero_word  = carry_word;
    scan_known = f2_target || carry_known;
    scan_run   = f2_target ? 3'd0 : carry_run;
    scan_seen  = !f2_target && carry_seen;
    done       = 1'b0;
    for (int w = 0; w < WIN_SYL; w++) begin
      if (win_valid[w] && !done) begin
        if (scan_known && !scan_seen && win_zero[w]) begin
          scan_seen  = 1'b1;
          zero_here  = 1'b1;
          zero_index = (WIN_IDX_W + 2)'(w) - (WIN_IDX_W + 2)'(scan_run);
          zero_word  = win_syl[w];
        end
        if (win_stop[w]) begin
          if (scan_seen && zero_here && zero_index >= 0 &&
              11'(zero_index) + 11'(zero_word[9:0]) <= 11'(win_end)) begin
            scan_seen = 1'b0;
          end else if (scan_seen) begin
            zero_found = scan_known;
            zero_stop  = WIN_IDX_W'(w);
            done       = 1'b1;
          end
          scan_run   = '0;
          scan_known = 1'b1;
        end else if (scan_run == 3'(MAX_SYL - 1)) begin
          scan_run  = '0;
          scan_seen = 1'b0;
        end else begin
          scan_run = scan_run + 3'd1;
        end
      end
    end
  end

  logic signed [ADDR_W-1:0] zero_offset;

  assign zero_offset = ADDR_W'(zero_index) <<< 2;
  assign zero_bundle = zero_here ? f2_base + zero_offset : carry_bundle;

  assign f2_base = {f2_pc[ADDR_W-1:5], 5'b0};
  assign pushed_end = f2_second ? f2_base + ONE_LINE + ADDR_W'({f2_last1, 2'b00}) :
      f2_base + ADDR_W'({f2_last0, 2'b00});
  assign zero_end = zero_bundle + ADDR_W'({zero_word[9:0], 2'b00});
  assign zero_fallthrough = f2_base + ADDR_W'({zero_stop, 2'b00}) + ADDR_W'(4);

  // A window the fetcher cut at a skip already ends at the setup bundle
  assign zero_go = f2_valid && !f2_retry && !f2_skip && zero_found && zero_end > pushed_end &&
      zero_end > zero_fallthrough;

  always_ff @(posedge clk) begin
    if (rst) begin
      carry_known <= 1'b0;
      carry_run   <= '0;
      carry_seen  <= 1'b0;
    end else if (push_valid[0]) begin
      carry_known <= scan_known && !zero_found;
      carry_run   <= scan_run;
      carry_seen  <= scan_seen && !zero_found;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid[0]) begin
      carry_bundle <= zero_bundle;
      carry_word   <= zero_word;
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
    end else if (fetch_go && back.skip) begin
      zero_jump = 1'b1;
    end
  end

endmodule

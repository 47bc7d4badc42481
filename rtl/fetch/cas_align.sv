// ============================================================================
// cas_align.sv : bundle alignment, predecode and fetch-side loop copy
// ============================================================================
module cas_align
  import cas_pkg::*;
  import cas_fetch_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst,
    input  logic                          redirect,
    input  logic        [     ADDR_W-1:0] redirect_pc,
    input  logic                          redirect_halt,
    input  loop_set_t                     arch_loops,
    input  loop_count_t                   loop_count,
    output logic        [            4:0] count_reg,
    input  logic        [           31:0] count_value,
    input  logic                          count_final,
    input  logic                          resync,
    input  logic                          zero_jump,
    input  logic        [     ADDR_W-1:0] zero_from,
    input  logic        [     ADDR_W-1:0] zero_to,
    input  logic        [            1:0] view_valid,
    input  fq_entry_t   [            1:0] view,
    input  logic        [QUEUE_AHEAD-1:0] ahead_valid,
    input  fq_span_t    [QUEUE_AHEAD-1:0] ahead,
    output logic        [            1:0] pop,
    output logic                          head_update,
    output logic        [  SYL_IDX_W-1:0] head_first,
    output logic                          park,
    output logic                          restart,
    output logic        [     ADDR_W-1:0] restart_pc,
    output logic                          restart_suppress,
    output logic                          restart_aligned,
    output loop_set_t                     restart_loops,
    output logic        [      LOOPS-1:0] restart_moved,
    output logic                          trim,
    output logic        [QUEUE_CNT_W-1:0] trim_keep,
    output logic        [  SYL_CNT_W-1:0] trim_last,
    output logic                          skip,
    output logic                          uncut,
    output logic        [AHEAD_IDX_W-1:0] skip_drop,
    output logic        [  SYL_IDX_W-1:0] skip_first,
    output logic                          setup_valid,
    output logic                          setup_loop,
    output loop_reg_t                     setup_reg,
    output logic                          fb_valid,
    output fbundle_t                      fb,
    input  logic                          fb_ready,
    output logic                          emit,
    output logic                          replay,
    output logic                          prefetched,
    output logic        [     ADDR_W-1:0] src_pc,
    output logic        [     ADDR_W-1:0] fallthrough,
    output logic        [     ADDR_W-1:0] next_pc,
    output logic                          plain,
    output lbuf_entry_t                   emit_entry,
    output loop_set_t                     loops_eff,
    output loop_set_t                     loops_next,
    input  logic                          lbuf_hit,
    input  logic        [     ADDR_W-1:0] lbuf_start,
    input  logic        [     ADDR_W-1:0] lbuf_end,
    input  lbuf_entry_t                   lbuf_entry,
    input  logic        [ LBUF_IDX_W-1:0] lbuf_index,
    input  logic        [ LBUF_IDX_W-1:0] lbuf_last_index,
    output logic                          lbuf_load_head,
    output logic                          lbuf_load_next
);

  localparam int WIN_IDX_W = SYL_IDX_W + 1;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  logic                   active;
  logic      [ADDR_W-1:0] expect_pc;
  loop_set_t              loops_q;
  logic                   reload;
  logic                   skid_valid;

  assign loops_eff = reload ? arch_loops : loops_q;

  // --------------------------------------------------------------------------
  // Stream head
  // --------------------------------------------------------------------------
  fq_entry_t                             head;
  fq_entry_t                             follow;
  logic      [    ADDR_W-1:0]            head_pc;
  logic                                  mismatch;
  logic                                  contiguous;
  logic      [2*LINE_SYL-1:0][SYL_W-1:0] joined;

  assign head = view[0];
  assign follow = view[1];
  assign head_pc = {head.line, head.first, 2'b00};
  assign mismatch = view_valid[0] && head_pc != expect_pc;
  assign contiguous = view_valid[1] && head.last == SYL_CNT_W'(LINE_SYL) && follow.first == '0 &&
      line_follows(head.line, follow.line);
  assign joined = {follow.data, head.data};

  // --------------------------------------------------------------------------
  // Stop-bit scan
  // --------------------------------------------------------------------------
  logic [MAX_SYL-1:0][SYL_W-1:0] window;
  logic [MAX_SYL-1:0]            in_head;
  logic [MAX_SYL-1:0]            in_follow;
  logic [        2:0]            nsyl;
  logic                          whole;
  logic                          straddle;
  logic                          no_stop;

  always_comb begin
    for (int k = 0; k < MAX_SYL; k++) begin
      logic [WIN_IDX_W-1:0] index;
      index = WIN_IDX_W'(head.first) + WIN_IDX_W'(k);
      window[k] = joined[index];
      in_head[k] = index < WIN_IDX_W'(head.last);
      in_follow[k] = !in_head[k] && contiguous &&
          (index - WIN_IDX_W'(LINE_SYL)) < WIN_IDX_W'(follow.last);
    end
  end

  always_comb begin
    logic done;
    done     = 1'b0;
    nsyl     = '0;
    whole    = 1'b0;
    straddle = 1'b0;
    no_stop  = 1'b0;
    for (int k = 0; k < MAX_SYL; k++) begin
      if (!done) begin
        if (!(in_head[k] || in_follow[k])) begin
          done     = 1'b1;
          straddle = view_valid[1];
        end else if (window[k][STOP_BIT]) begin
          done  = 1'b1;
          whole = 1'b1;
          nsyl  = 3'(k + 1);
        end else if (k == MAX_SYL - 1) begin
          whole   = 1'b1;
          no_stop = 1'b1;
          nsyl    = 3'(MAX_SYL);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bundle and consumption
  // --------------------------------------------------------------------------
  logic [MAX_SYL-1:0][SYL_W-1:0] syllables;
  logic [        2:0]            used_head;
  logic [        2:0]            used_follow;
  logic                          fetch_fault;
  logic                          fetch_error;

  always_comb begin
    used_head   = '0;
    used_follow = '0;
    for (int k = 0; k < MAX_SYL; k++) begin
      syllables[k] = (3'(k) < nsyl) ? window[k] : '0;
      if (3'(k) < nsyl && in_head[k]) begin
        used_head = used_head + 3'd1;
      end
      if (3'(k) < nsyl && in_follow[k]) begin
        used_follow = used_follow + 3'd1;
      end
    end
  end

  // The cause is that of the first denied or failed line in address order. A bundle that starts
  // in a failed line was never read, so whatever it runs on into, it raises FETCH_ERROR.
  assign fetch_fault = head.fault || (!head.error && used_follow != '0 && follow.fault);
  assign fetch_error = head.error || (used_follow != '0 && follow.error);

  // --------------------------------------------------------------------------
  // Source select, fetched line or loop buffer
  // --------------------------------------------------------------------------
  logic [MAX_SYL-1:0][SYL_W-1:0] src_syl;
  logic [        2:0]            src_nsyl;
  logic                          src_no_stop;
  logic                          src_fault;

  assign src_pc      = replay ? expect_pc : head_pc;
  assign src_syl     = replay ? lbuf_entry.syl : syllables;
  assign src_nsyl    = replay ? lbuf_entry.nsyl : nsyl;
  assign src_no_stop = replay ? lbuf_entry.no_stop : no_stop;
  // A bundle from a denied or failed line traps, so nothing in it is decoded here
  assign src_fault   = !replay && (fetch_fault || fetch_error);

  // Sums on src_pc are split at a line or page, and the stop bits and scalar offset add only into
  // the low part and pick an upper part that was incremented beside the scan
  localparam int PAGE_LSB = 12;

  logic [     LINE_ADDR_W-1:0] src_line_next;
  logic [ADDR_W-PAGE_LSB-1:0] src_page_next;
  logic [ADDR_W-PAGE_LSB-1:0] src_page_after;
  logic [                3:0] fall_low;

  assign src_line_next  = src_pc[ADDR_W-1:5] + LINE_ADDR_W'(1);
  assign src_page_next  = src_pc[ADDR_W-1:PAGE_LSB] + (ADDR_W - PAGE_LSB)'(1);
  assign src_page_after = src_pc[ADDR_W-1:PAGE_LSB] + (ADDR_W - PAGE_LSB)'(2);
  assign fall_low       = {1'b0, src_pc[4:2]} + {1'b0, src_nsyl};
  assign fallthrough    = {fall_low[3] ? src_line_next : src_pc[ADDR_W-1:5], fall_low[2:0],
                           src_pc[1:0]};

  always_comb begin
    pop         = '0;
    head_update = 1'b0;
    head_first  = '0;
    if (!emit || replay || skip || uncut) begin
      pop = '0;
    end else if (used_follow == '0) begin
      if (WIN_IDX_W'(head.first) + WIN_IDX_W'(nsyl) == WIN_IDX_W'(head.last)) begin
        pop = 2'd1;
      end else begin
        head_update = 1'b1;
        head_first  = head.first + SYL_IDX_W'(nsyl);
      end
    end else if (SYL_CNT_W'(used_follow) == follow.last) begin
      pop = 2'd2;
    end else begin
      pop         = 2'd1;
      head_update = 1'b1;
      head_first  = SYL_IDX_W'(used_follow);
    end
  end

  // --------------------------------------------------------------------------
  // Predecode of the scalar syllable
  // --------------------------------------------------------------------------
  logic [ SYL_W-1:0] scalar;
  logic [       2:0] scalar_at;
  logic              has_scalar;
  logic [       5:0] opcode;
  logic              is_jump;
  logic              is_hint;
  logic              is_loopi;
  logic              is_loopr;
  logic [ADDR_W-1:0] target;
  logic [ADDR_W-1:0] setup_end;

  // The first scalar syllable of the window is picked before the stop bits are known, and the
  // bundle length only decides whether it belongs to the bundle. Without one in the bundle,
  // scalar holds a syllable of a later bundle, and every use of it is gated by the decodes below.
  logic [MAX_SYL-1:0][SYL_W-1:0] scalar_window;

  assign scalar_window = replay ? lbuf_entry.syl : window;

  always_comb begin
    scalar    = '0;
    scalar_at = 3'(MAX_SYL);
    for (int k = MAX_SYL - 1; k >= 0; k--) begin
      if (syl_class_e'(scalar_window[k][30:28]) == CLS_S) begin
        scalar    = scalar_window[k];
        scalar_at = 3'(k);
      end
    end
  end

  assign has_scalar = scalar_at < src_nsyl;

  assign opcode = scalar[27:22];
  assign is_jump = has_scalar && !src_fault && (opcode == S_J || opcode == S_CALL);
  assign is_hint  = has_scalar && !src_fault && opcode >= (S_BEQ | S_BR_HINT) &&
      opcode <= (S_BGEU | S_BR_HINT);
  assign is_loopi = has_scalar && !src_fault && opcode == S_LOOPI;
  assign is_loopr = has_scalar && !src_fault && opcode == S_LOOPR;

  always_comb begin
    if (is_jump) begin
      target = src_pc + {{8{scalar[21]}}, scalar[21:0], 2'b00};
    end else begin
      target = src_pc + {{18{scalar[11]}}, scalar[11:0], 2'b00};
    end
  end

  logic [PAGE_LSB-2:0] setup_low;
  logic [ADDR_W-PAGE_LSB-1:0] setup_page;

  assign setup_low  = {1'b0, src_pc[PAGE_LSB-1:2]} + {1'b0, scalar[9:0]};
  assign setup_page = setup_low[PAGE_LSB-2] ? src_page_next : src_pc[ADDR_W-1:PAGE_LSB];
  assign setup_end  = {setup_page, setup_low[PAGE_LSB-3:0], src_pc[1:0]};

  // Line after END, for the restart behind a restored line
  logic [LINE_ADDR_W-1:0] setup_line_next;
  logic [  PAGE_LSB-5:0] setup_line_low;

  assign setup_line_low  = {1'b0, setup_low[PAGE_LSB-3:3]} + (PAGE_LSB - 4)'(1);
  assign setup_line_next = {setup_line_low[PAGE_LSB-5] ?
      (setup_low[PAGE_LSB-2] ? src_page_after : src_page_next) : setup_page,
      setup_line_low[PAGE_LSB-6:0]};

  // Count register of a LOOPR, read from the register file as the setup is emitted. Decode marks
  // it final when no bundle in flight writes it, and the loop is then set up as a LOOPI would be.
  // A bundle without a scalar may name a register of a later bundle, and that value is not used.
  assign count_reg = scalar[16:12];

  always_comb begin
    setup_loop         = scalar[21];
    setup_reg.start_pc = fallthrough;
    setup_reg.end_pc   = setup_end;
    setup_reg.elem     = scalar[20];
    if (is_loopi) begin
      setup_reg.count   = 32'(scalar[19:10]);
      setup_reg.active  = scalar[19:10] != '0;
      setup_reg.pending = 1'b0;
      setup_reg.skip    = scalar[19:10] == '0;
    end else if (count_final) begin
      setup_reg.count   = count_value;
      setup_reg.active  = count_value != '0;
      setup_reg.pending = 1'b0;
      setup_reg.skip    = count_value == '0;
    end else begin
      setup_reg.count   = '0;
      setup_reg.active  = 1'b1;
      setup_reg.pending = 1'b1;
      setup_reg.skip    = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Next bundle prediction
  // --------------------------------------------------------------------------
  loop_result_t back;
  logic         jump_now;

  // Each END is compared with every bundle length, so that the stop bits only select the hit
  logic [LOOPS-1:0] end_hit;

  always_comb begin
    for (int n = 0; n < LOOPS; n++) begin
      end_hit[n] = loops_eff[n].active && pc_reaches(loops_eff[n].end_pc, src_pc, src_nsyl);
    end
  end

  assign back = loop_back_hit(loops_eff, end_hit, fallthrough);

  logic unused_bits;
  assign unused_bits = ^{back.back, back.skip, back.cut_pc, scalar[31:28], redirect_pc[1:0]};

  logic [LOOPS-1:0] next_moved;

  always_comb begin
    loops_next = loops_eff;
    next_moved = '0;
    jump_now   = 1'b0;
    if (is_jump || is_hint) begin
      next_pc  = target;
      jump_now = 1'b1;
    end else if (is_loopi || is_loopr) begin
      loops_next[setup_loop] = setup_reg;
      next_pc                = setup_reg.active ? fallthrough : setup_end;
      jump_now               = !setup_reg.active;
    end else begin
      loops_next = back.loops;
      next_moved = back.moved;
      next_pc    = back.next_pc;
    end
  end

  // --------------------------------------------------------------------------
  // Emission
  // --------------------------------------------------------------------------
  logic head_ok;
  logic src_ok;

  assign head_ok = active && !redirect && view_valid[0] && !mismatch && !resync;
  assign src_ok  = replay || (view_valid[0] && !mismatch && whole);
  assign emit    = active && !redirect && !resync && src_ok && !skid_valid;
  assign plain   = !src_fault && !is_jump && !is_hint && !is_loopi && !is_loopr;

  always_comb begin
    emit_entry.last    = 1'b0;
    emit_entry.no_stop = src_no_stop;
    emit_entry.nsyl    = src_nsyl;
    emit_entry.syl     = src_syl;
  end

  // --------------------------------------------------------------------------
  // Loop buffer replay
  // --------------------------------------------------------------------------
  logic         enter;
  logic         proceed;
  logic         leave;
  logic         prefetch;
  loop_result_t exit_eval;
  logic         exit_at_start;

  // Replay is not entered from the fetched stream for a final pass, because the fetcher already
  // holds the exit path and a parked fetcher could not read it in time after a short body.
  assign enter = emit && lbuf_hit && !jump_now && (replay || exit_at_start);
  assign proceed = replay && emit && !enter && !lbuf_entry.last && next_pc == fallthrough;
  assign leave = replay && emit && !enter && !proceed;

  // The END of every loop in loops_next is known before the loop decodes settle
  logic [LOOPS-1:0] exit_hit;

  always_comb begin
    for (int n = 0; n < LOOPS; n++) begin
      if ((is_loopi || is_loopr) && !(is_jump || is_hint) && setup_loop == 1'(n)) begin
        exit_hit[n] = loops_next[n].active && setup_end == lbuf_end;
      end else begin
        exit_hit[n] = loops_next[n].active && loops_eff[n].end_pc == lbuf_end;
      end
    end
  end

  assign exit_eval = loop_back_hit(loops_next, exit_hit, lbuf_end);

  // Whether the exit evaluation lands on the buffered START, with each candidate compared ahead
  // of the loop-back that picks it
  logic [LOOPS-1:0] start_hit;
  logic             through_start;

  always_comb begin
    through_start = pc_reaches(lbuf_start, src_pc, src_nsyl);
    for (int n = 0; n < LOOPS; n++) begin
      if ((is_loopi || is_loopr) && !(is_jump || is_hint) && setup_loop == 1'(n)) begin
        start_hit[n] = through_start;
      end else begin
        start_hit[n] = loops_eff[n].start_pc == lbuf_start;
      end
    end
    if (!exit_eval.back) begin
      exit_at_start = lbuf_end == lbuf_start;
    end else if (exit_eval.moved == 2'b10) begin
      exit_at_start = start_hit[1];
    end else begin
      exit_at_start = start_hit[0];
    end
  end

  // Fetch the exit path while the last bundle of the final iteration replays, so the exit costs
  // no bubble. A one-bundle loop starts it on its loop-back into the final iteration.
  assign prefetch = !prefetched && !exit_at_start &&
      ((proceed && lbuf_index + LBUF_IDX_W'(1) == lbuf_last_index) ||
       (replay && enter && lbuf_last_index == '0));

  assign lbuf_load_head = enter;
  assign lbuf_load_next = proceed;
  assign park = enter && (!replay || prefetched);

  logic unused_exit;
  assign unused_exit = ^{exit_eval.back, exit_eval.skip, exit_eval.cut_pc};

  // --------------------------------------------------------------------------
  // First loop-back of a new loop
  // --------------------------------------------------------------------------
  // The line fetcher learns of a setup only when AL emits it, and may have fetched past END by
  // then. When the line holding the last body syllable is queued or arriving, the queue is cut
  // after it and the fetcher restarts where the first pass goes back to, with that loop-back
  // already taken. A loop of no trips skips to END inside the queue instead. The fetcher itself
  // takes the new loop into account for the window it reads in this cycle.
  loop_result_t                   first_back;
  logic         [  SYL_CNT_W-1:0] end_last;
  logic         [QUEUE_AHEAD-1:0] end_seen;
  logic         [QUEUE_AHEAD-1:0] skip_seen;
  logic         [QUEUE_AHEAD-1:0] uncut_seen;
  logic                           setup_emit;

  // Used only for a setup, whose loops_next is loops_setup, so the jump and loop decodes stay
  // off it
  loop_set_t        loops_setup;
  logic [LOOPS-1:0] first_hit;

  always_comb begin
    loops_setup             = loops_eff;
    loops_setup[setup_loop] = setup_reg;
    for (int n = 0; n < LOOPS; n++) begin
      if (setup_loop == 1'(n)) begin
        first_hit[n] = setup_reg.active;
      end else begin
        first_hit[n] = loops_eff[n].active && loops_eff[n].end_pc == setup_end;
      end
    end
  end

  assign first_back = loop_back_hit(loops_setup, first_hit, setup_end);
  assign end_last   = setup_end[4:2] == '0 ? SYL_CNT_W'(LINE_SYL) : SYL_CNT_W'(setup_end[4:2]);
  assign setup_emit = emit && !replay && (is_loopi || is_loopr);

  // Spans left after this bundle; the span it ends in keeps its old first syllable
  always_comb begin
    for (int k = 0; k < QUEUE_AHEAD; k++) begin
      logic kept;
      kept = ahead_valid[k] && AHEAD_IDX_W'(k) >= AHEAD_IDX_W'(used_follow != '0);
      end_seen[k] = kept && ahead[k].last >= end_last && SYL_CNT_W'(ahead[k].first) < end_last &&
          (setup_end[4:2] == '0 ? line_follows(ahead[k].line, setup_end[ADDR_W-1:5]) :
           ahead[k].line == setup_end[ADDR_W-1:5]);
      skip_seen[k] = kept && ahead[k].line == setup_end[ADDR_W-1:5] &&
          ahead[k].first <= setup_end[4:2] && ahead[k].last > SYL_CNT_W'(setup_end[4:2]);
      uncut_seen[k] = kept && ahead[k].line == setup_end[ADDR_W-1:5] &&
          ahead[k].first <= setup_end[4:2] && ahead[k].last == SYL_CNT_W'(setup_end[4:2]) &&
          setup_end[4:2] != '0;
    end
  end

  // The line fetcher already went on to the END of this loop of no trips
  logic              followed_q;
  logic [ADDR_W-1:0] followed_from_q;
  logic [ADDR_W-1:0] followed_to_q;
  logic              followed;

  assign followed = setup_emit && jump_now && followed_q &&
      pc_reaches(followed_from_q, src_pc, src_nsyl) && followed_to_q == setup_end;

  always_comb begin
    trim      = 1'b0;
    trim_keep = '0;
    skip      = 1'b0;
    skip_drop = '0;
    uncut     = 1'b0;
    if (setup_emit && !enter && !jump_now && first_back.back) begin
      for (int k = QUEUE_AHEAD - 1; k >= 0; k--) begin
        if (end_seen[k]) begin
          trim      = 1'b1;
          trim_keep = QUEUE_CNT_W'(k + 1 - int'(pop));
        end
      end
    end
    if (setup_emit && jump_now) begin
      for (int k = QUEUE_AHEAD - 1; k >= 0; k--) begin
        if (skip_seen[k]) begin
          skip      = 1'b1;
          skip_drop = AHEAD_IDX_W'(k);
        end
      end
      // Every line queued after the setup bundle was read before the fetcher turned
      if (!skip && followed) begin
        trim      = 1'b1;
        trim_keep = '0;
      end
      // The cut for an enclosing loop that ends at the same END left the END bundle in the queued
      // line, so that line is restored and the fetcher goes on after it
      if (!skip && !followed) begin
        for (int k = QUEUE_AHEAD - 1; k >= 0; k--) begin
          if (uncut_seen[k]) begin
            uncut     = 1'b1;
            skip_drop = AHEAD_IDX_W'(k);
          end
        end
      end
    end
  end

  assign trim_last  = end_last;
  assign skip_first = setup_end[4:2];

  logic unused_first;
  assign unused_first = ^{first_back.skip, first_back.cut_pc};

  // --------------------------------------------------------------------------
  // Restarts of the line fetcher
  // --------------------------------------------------------------------------
  // The loops advanced in the restart state are named by the evaluations that made it, not found
  // by comparing counts in F1, which would put a 32-bit compare behind the whole align stage.
  always_comb begin
    restart          = 1'b0;
    restart_pc       = expect_pc;
    restart_suppress = 1'b0;
    restart_aligned  = 1'b1;
    restart_loops    = loops_eff;
    restart_moved    = '0;
    if (active && !redirect) begin
      if (resync) begin
        restart = 1'b1;
      end else if (replay) begin
        if (prefetch) begin
          restart       = 1'b1;
          restart_pc    = exit_eval.next_pc;
          restart_loops = exit_eval.loops;
          restart_moved = next_moved | exit_eval.moved;
        end else if (leave && !prefetched) begin
          restart       = 1'b1;
          restart_pc    = next_pc;
          restart_loops = loops_next;
          restart_moved = next_moved;
        end
      end else if (mismatch) begin
        restart = 1'b1;
      end else if (head_ok && straddle && !whole) begin
        restart          = 1'b1;
        restart_suppress = 1'b1;
      end else if (emit && jump_now && uncut) begin
        restart         = 1'b1;
        restart_pc      = {setup_line_next, 5'b0};
        restart_aligned = 1'b0;
        restart_loops   = loops_next;
        restart_moved   = next_moved;
      end else if (emit && jump_now && !skip && !followed) begin
        restart       = 1'b1;
        restart_pc    = next_pc;
        restart_loops = loops_next;
        restart_moved = next_moved;
      end else if (trim && !jump_now) begin
        restart       = 1'b1;
        restart_pc    = first_back.next_pc;
        restart_loops = first_back.loops;
        restart_moved = next_moved | first_back.moved;
      end
    end
  end

  assign setup_valid = setup_emit && (!jump_now || skip || followed || uncut);

  always_ff @(posedge clk) begin
    if (rst || redirect || park || restart) begin
      followed_q <= 1'b0;
    end else if (zero_jump) begin
      followed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (zero_jump) begin
      followed_from_q <= zero_from;
      followed_to_q   <= zero_to;
    end
  end

  // --------------------------------------------------------------------------
  // Register count from decode
  // --------------------------------------------------------------------------
  // A setup of the same loop emitted in this cycle is younger than the forwarded count
  loop_count_t count_fwd;

  always_comb begin
    count_fwd = loop_count;
    if (emit && (is_loopi || is_loopr) && setup_loop == loop_count.loop) begin
      count_fwd.valid = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      active     <= 1'b0;
      expect_pc  <= ITCM_BASE;
      loops_q    <= '0;
      reload     <= 1'b0;
      replay     <= 1'b0;
      prefetched <= 1'b0;
    end else if (redirect) begin
      active     <= !redirect_halt;
      expect_pc  <= {redirect_pc[ADDR_W-1:2], 2'b00};
      reload     <= 1'b1;
      replay     <= 1'b0;
      prefetched <= 1'b0;
    end else begin
      reload  <= 1'b0;
      loops_q <= loop_resolve(loops_eff, loops_eff, '0, count_fwd, 1'b0);
      if (emit) begin
        expect_pc <= next_pc;
        loops_q   <= loop_resolve(loops_eff, loops_next, next_moved, count_fwd, 1'b0);
      end
      if (resync || leave) begin
        prefetched <= 1'b0;
      end else if (prefetch) begin
        prefetched <= 1'b1;
      end else if (enter) begin
        prefetched <= 1'b0;
      end
      if (resync || leave) begin
        replay <= 1'b0;
      end else if (enter) begin
        replay <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output register and skid entry
  // --------------------------------------------------------------------------
  // AL emits while the skid entry is free, which is known from registers, so the ready from decode
  // only steers these two registers and stays off every path through AL. A bundle emitted while
  // decode holds fb waits in the skid entry, so the rate stays at one bundle a cycle.
  fbundle_t emitted;
  fbundle_t skid;
  logic     fb_take;

  assign fb_take = !fb_valid || fb_ready;

  always_comb begin
    emitted.pc          = src_pc;
    emitted.next_pc     = next_pc;
    emitted.nsyl        = src_nsyl;
    emitted.syl         = src_syl;
    emitted.tail_mask   = loop_tail_mask(loops_eff, src_pc);
    emitted.fetch_fault = !replay && fetch_fault;
    emitted.fetch_error = !replay && fetch_error && !fetch_fault;
    emitted.no_stop     = src_no_stop;
  end

  always_ff @(posedge clk) begin
    if (rst || redirect) begin
      fb_valid   <= 1'b0;
      skid_valid <= 1'b0;
    end else if (fb_take) begin
      fb_valid   <= skid_valid || emit;
      skid_valid <= 1'b0;
    end else if (emit) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fb_take && skid_valid) begin
      fb <= skid;
    end else if (fb_take && emit) begin
      fb <= emitted;
    end
    if (!fb_take && emit) begin
      skid <= emitted;
    end
  end

endmodule

// ============================================================================
// cas_fetch_pkg.sv : fetch types and loop evaluation functions
// ============================================================================
package cas_fetch_pkg;
  import cas_pkg::*;

  // --------------------------------------------------------------------------
  // Lines and queue
  // --------------------------------------------------------------------------
  localparam int LINE_SYL = 8;
  localparam int LINE_BYTES = 32;
  localparam int LINE_NUM_W = 11;
  localparam int LINE_ADDR_W = ADDR_W - 5;
  localparam int SYL_IDX_W = 3;
  localparam int SYL_CNT_W = 4;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = 2;
  localparam int QUEUE_CNT_W = 3;
  localparam int QUEUE_AHEAD = QUEUE_DEPTH + 2;
  localparam int AHEAD_IDX_W = 3;
  localparam int ITCM_MACROS = 8;
  localparam int MACRO_ROW_W = 8;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0]         line;
    logic [SYL_IDX_W-1:0]           first;
    logic [SYL_CNT_W-1:0]           last;
    logic                           fault;
    logic                           error;
    logic [LINE_SYL-1:0][SYL_W-1:0] data;
  } fq_entry_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [SYL_IDX_W-1:0]   first;
    logic [SYL_CNT_W-1:0]   last;
  } fq_span_t;

  // Whether line is exactly one past base, from the bits that differ and without a carry chain.
  // The bits that differ must be a low run, of ones in base and zeros in line except at its top.
  function automatic logic line_follows(logic [LINE_ADDR_W-1:0] base,
                                        logic [LINE_ADDR_W-1:0] line);
    logic [LINE_ADDR_W-1:0] differ;
    logic                   follows;
    differ  = base ^ line;
    follows = differ[0];
    for (int i = 0; i < LINE_ADDR_W - 1; i++) begin
      if (differ[i+1] && !differ[i]) begin
        follows = 1'b0;
      end
      if (differ[i] && differ[i+1] && !(base[i] && !line[i])) begin
        follows = 1'b0;
      end
      if (differ[i] && !differ[i+1] && !(!base[i] && line[i])) begin
        follows = 1'b0;
      end
    end
    return follows;
  endfunction

  // Whether pc is exactly from plus length words, with the line compares off the length
  function automatic logic pc_reaches(logic [ADDR_W-1:0] pc, logic [ADDR_W-1:0] from,
                                      logic [2:0] length);
    logic [3:0] low;
    logic       same_line;
    logic       next_line;
    low       = {1'b0, from[4:2]} + {1'b0, length};
    same_line = pc[ADDR_W-1:5] == from[ADDR_W-1:5];
    next_line = line_follows(from[ADDR_W-1:5], pc[ADDR_W-1:5]);
    return pc[1:0] == from[1:0] && pc[4:2] == low[2:0] && (low[3] ? next_line : same_line);
  endfunction

  // --------------------------------------------------------------------------
  // Loop buffer
  // --------------------------------------------------------------------------
  localparam int LBUF_IDX_W = $clog2(LBUF_ENTRIES);
  localparam int LBUF_RAM_W = 256;

  typedef struct packed {
    logic                          last;
    logic                          no_stop;
    logic [2:0]                    nsyl;
    logic [MAX_SYL-1:0][SYL_W-1:0] syl;
  } lbuf_entry_t;

  localparam int LBUF_ENTRY_W = $bits(lbuf_entry_t);

  // --------------------------------------------------------------------------
  // Loop state
  // --------------------------------------------------------------------------
  localparam int LOOPS = 2;
  localparam logic [31:0] STEP_ELEMENT = 32'd8;
  localparam logic [31:0] STEP_TRIP = 32'd1;
  localparam int PENDING_BACKS = 3;

  typedef struct packed {
    logic [ADDR_W-1:0] start_pc;
    logic [ADDR_W-1:0] end_pc;
    logic [31:0]       count;
    logic              active;
    logic              elem;
    logic              pending;
    logic              skip;
  } loop_reg_t;

  typedef loop_reg_t [LOOPS-1:0] loop_set_t;

  typedef struct packed {
    logic              back;
    logic              skip;
    logic [LOOPS-1:0]  moved;
    logic [ADDR_W-1:0] next_pc;
    logic [ADDR_W-1:0] cut_pc;
    loop_set_t         loops;
  } loop_result_t;

  function automatic logic [31:0] loop_step(logic elem);
    return elem ? STEP_ELEMENT : STEP_TRIP;
  endfunction

  function automatic logic [LANES-1:0] loop_tail_mask(loop_set_t loops, logic [ADDR_W-1:0] pc);
    logic [LANES-1:0] mask;
    mask = '1;
    for (int n = 0; n < LOOPS; n++) begin
      if (loops[n].active && !loops[n].pending && loops[n].elem && loops[n].count < 32'd8 &&
          pc >= loops[n].start_pc && pc < loops[n].end_pc) begin
        mask &= LANES'((9'd1 << loops[n].count[3:0]) - 9'd1);
      end
    end
    return mask;
  endfunction

  // The count one step on, with the step as a constant
  function automatic logic [31:0] loop_up(logic [31:0] count, logic elem);
    return elem ? count + STEP_ELEMENT : count + STEP_TRIP;
  endfunction

  // One loop at its end: go back or finish
  function automatic loop_reg_t loop_advance(loop_reg_t loop, output logic back);
    loop_reg_t next;
    next = loop;
    back = loop.pending || loop.count > loop_step(loop.elem);
    if (loop.pending) begin
      next.count = loop_up(loop.count, loop.elem);
    end else if (back) begin
      next.count = loop.elem ? loop.count - STEP_ELEMENT : loop.count - STEP_TRIP;
    end else begin
      next.count  = '0;
      next.active = 1'b0;
    end
    return next;
  endfunction

  // A pending count arrives. Loop-backs taken meanwhile are subtracted, so the copy ends as if the
  // count had been known at the setup. Both differences come from registers, and the loop-back of
  // this cycle only selects between them. A count already used up ends the loop when spent_ends is
  // set and leaves it pending otherwise. AL keeps it pending, because the stream it emitted is
  // wrong already and the commit check will redirect it. The line fetcher must end it, because it
  // may be waiting at the END of that loop for this count.
  function automatic loop_set_t loop_resolve(loop_set_t base, loop_set_t next,
                                             logic [LOOPS-1:0] advance, loop_count_t fwd,
                                             logic spent_ends);
    loop_set_t                   result;
    logic      [LOOPS-1:0]       ahead_stay;
    logic      [LOOPS-1:0]       ahead_moved;
    logic      [LOOPS-1:0][31:0] stay;
    logic      [LOOPS-1:0][31:0] moved;
    logic                        advanced;

    // Both loops are worked out from the base alone and the forwarded loop only selects, so
    // the late loop number and loop-back stay off the subtractions
    for (int n = 0; n < LOOPS; n++) begin
      logic [31:0] used;
      logic [31:0] reach;
      used           = base[n].count;
      reach          = loop_up(base[n].count, base[n].elem);
      stay[n]        = fwd.count - used;
      moved[n]       = fwd.count - reach;
      ahead_stay[n]  = fwd.count > used;
      ahead_moved[n] = fwd.count > reach;
    end

    result   = next;
    advanced = advance[fwd.loop];
    if (fwd.valid && base[fwd.loop].pending && next[fwd.loop].pending) begin
      if (advanced ? ahead_moved[fwd.loop] : ahead_stay[fwd.loop]) begin
        result[fwd.loop].pending = 1'b0;
        result[fwd.loop].count   = advanced ? moved[fwd.loop] : stay[fwd.loop];
      end else if (spent_ends) begin
        result[fwd.loop].pending = 1'b0;
        result[fwd.loop].count   = '0;
        result[fwd.loop].active  = 1'b0;
      end
    end
    return result;
  endfunction

  // Loop-back of a bundle whose fall-through is known, loop 1 first
  function automatic loop_result_t loop_back(loop_set_t loops, logic [ADDR_W-1:0] fallthrough);
    logic [LOOPS-1:0] hit;
    for (int n = 0; n < LOOPS; n++) begin
      hit[n] = loops[n].active && loops[n].end_pc == fallthrough;
    end
    return loop_back_hit(loops, hit, fallthrough);
  endfunction

  // The same with the END compares made by the caller, which can then take them off a late
  // fall-through
  function automatic loop_result_t loop_back_hit(loop_set_t loops, logic [LOOPS-1:0] hit,
                                                 logic [ADDR_W-1:0] fallthrough);
    loop_result_t result;
    logic         hit1;
    logic         hit0;
    logic         back1;
    logic         back0;
    result.loops   = loops;
    result.back    = 1'b0;
    result.skip    = 1'b0;
    result.moved   = '0;
    result.next_pc = fallthrough;
    result.cut_pc  = fallthrough;
    hit1           = hit[1];
    hit0           = hit[0];
    back1          = 1'b0;
    back0          = 1'b0;
    if (hit1) begin
      result.loops[1] = loop_advance(loops[1], back1);
      result.moved[1] = 1'b1;
    end
    if (hit0 && !back1) begin
      result.loops[0] = loop_advance(loops[0], back0);
      result.moved[0] = 1'b1;
    end
    if (back1) begin
      result.back    = 1'b1;
      result.next_pc = loops[1].start_pc;
    end else if (back0) begin
      result.back    = 1'b1;
      result.next_pc = loops[0].start_pc;
    end
    return result;
  endfunction

  // Loop-back of the line fetcher over the byte range (low, high]. Besides the END of an active
  // loop, the START of a loop last set up with no trips is a transfer point, taken on to its END,
  // because that setup is expected to skip its body again. At one address the skip comes first.
  function automatic loop_result_t loop_back_range(loop_set_t loops, logic [ADDR_W-1:0] low,
                                                   logic [ADDR_W-1:0] high);
    loop_result_t                         result;
    logic         [LOOPS-1:0]             event_in;
    logic         [LOOPS-1:0][ADDR_W-1:0] point;
    logic                                 one_first;
    logic                                 first;
    logic                                 later;
    logic                                 back_a;
    logic                                 back_b;
    loop_reg_t    [LOOPS-1:0]             advanced;
    logic         [LOOPS-1:0]             goes_back;
    // Both loops are advanced before the order is known, which then only selects
    for (int n = 0; n < LOOPS; n++) begin
      advanced[n] = loop_advance(loops[n], goes_back[n]);
    end
    result.loops   = loops;
    result.back    = 1'b0;
    result.skip    = 1'b0;
    result.moved   = '0;
    result.next_pc = high;
    result.cut_pc  = high;
    for (int n = 0; n < LOOPS; n++) begin
      point[n]    = loops[n].active ? loops[n].end_pc : loops[n].start_pc;
      event_in[n] = (loops[n].active || loops[n].skip) && point[n] > low && point[n] <= high;
    end
    one_first = event_in[1] && (!event_in[0] || point[1] < point[0] ||
        (point[1] == point[0] && (loops[0].active || !loops[1].active)));
    first = one_first;
    later = !one_first;
    back_a = 1'b0;
    back_b = 1'b0;
    if (event_in[first]) begin
      if (!loops[first].active) begin
        result.back    = 1'b1;
        result.skip    = 1'b1;
        result.next_pc = loops[first].end_pc;
        result.cut_pc  = loops[first].start_pc;
      end else begin
        result.loops[first] = advanced[first];
        back_a              = goes_back[first];
        result.moved[first] = 1'b1;
        if (back_a) begin
          result.back    = 1'b1;
          result.next_pc = loops[first].start_pc;
          result.cut_pc  = loops[first].end_pc;
        end else if (event_in[later] && !loops[later].active) begin
          result.back    = 1'b1;
          result.skip    = 1'b1;
          result.next_pc = loops[later].end_pc;
          result.cut_pc  = loops[later].start_pc;
        end else if (event_in[later]) begin
          result.loops[later] = advanced[later];
          back_b              = goes_back[later];
          result.moved[later] = 1'b1;
          if (back_b) begin
            result.back    = 1'b1;
            result.next_pc = loops[later].start_pc;
            result.cut_pc  = loops[later].end_pc;
          end
        end
      end
    end
    return result;
  endfunction

endpackage

// ============================================================================
// cas_fetch_queue.sv : fetch line queue with an F2 bypass view
// ============================================================================
module cas_fetch_queue
  import cas_pkg::*;
  import cas_fetch_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst,
    input  logic                        flush,
    input  logic      [            1:0] push_valid,
    input  fq_entry_t [            1:0] push_entry,
    input  logic      [            1:0] pop,
    input  logic                        head_update,
    input  logic      [  SYL_IDX_W-1:0] head_first,
    input  logic                        trim,
    input  logic      [QUEUE_CNT_W-1:0] trim_keep,
    input  logic      [  SYL_CNT_W-1:0] trim_last,
    input  logic                        skip,
    input  logic                        uncut,
    input  logic      [AHEAD_IDX_W-1:0] skip_drop,
    input  logic      [  SYL_IDX_W-1:0] skip_first,
    output logic      [            1:0] view_valid,
    output fq_entry_t [            1:0] view,
    output logic      [QUEUE_AHEAD-1:0] ahead_valid,
    output fq_span_t  [QUEUE_AHEAD-1:0] ahead,
    output logic      [QUEUE_CNT_W-1:0] count
);

  fq_entry_t [QUEUE_DEPTH-1:0] entries;
  logic      [QUEUE_PTR_W-1:0] head;
  logic      [QUEUE_PTR_W-1:0] head_next;
  logic      [QUEUE_PTR_W-1:0] tail;
  logic      [            1:0] pushes;
  logic      [QUEUE_PTR_W-1:0] trim_index;
  logic      [QUEUE_PTR_W-1:0] skip_index;
  logic      [QUEUE_DEPTH-1:0] head_hot;
  logic      [QUEUE_DEPTH-1:0] head_hot_next;
  logic      [QUEUE_PTR_W-1:0] head_load;
  logic      [QUEUE_CNT_W-1:0] count_next;

  // View selects, registered one-hot so that the count and head stay off the view muxes
  logic      [QUEUE_DEPTH-1:0] view_slot     [2];
  logic                        view_arriving [2];

  // Rotation of a one-hot slot select by a pointer distance
  function automatic logic [QUEUE_DEPTH-1:0] rotate(logic [QUEUE_DEPTH-1:0] hot,
                                                    logic [QUEUE_PTR_W-1:0] distance);
    logic [QUEUE_DEPTH-1:0] rotated;
    rotated = '0;
    for (int s = 0; s < QUEUE_DEPTH; s++) begin
      rotated[QUEUE_PTR_W'(s)+distance] = hot[s];
    end
    return rotated;
  endfunction

  // One-hot slot select, so that no pointer decode precedes the wide muxes
  function automatic fq_entry_t pick(fq_entry_t [QUEUE_DEPTH-1:0] slots,
                                     logic [QUEUE_DEPTH-1:0] hot);
    fq_entry_t picked;
    picked = '0;
    for (int s = 0; s < QUEUE_DEPTH; s++) begin
      picked |= slots[s] & {$bits(fq_entry_t){hot[s]}};
    end
    return picked;
  endfunction

  function automatic fq_span_t span_of(fq_entry_t entry);
    fq_span_t span;
    span.line  = entry.line;
    span.first = entry.first;
    span.last  = entry.last;
    return span;
  endfunction

  assign tail          = head + QUEUE_PTR_W'(count);
  assign pushes        = 2'(push_valid[0]) + 2'(push_valid[1]);
  assign head_next     = head + QUEUE_PTR_W'(pop);
  assign trim_index    = head_next + QUEUE_PTR_W'(trim_keep) - QUEUE_PTR_W'(1);
  assign skip_index    = head + QUEUE_PTR_W'(skip_drop);

  // --------------------------------------------------------------------------
  // Head view, queued entries first, then the lines arriving from F2
  // --------------------------------------------------------------------------
  localparam int ENTRY_W = $bits(fq_entry_t);

  logic view_one_in;

  assign view_one_in = view_arriving[1] && !view_arriving[0];

  always_comb begin
    view[0] = pick(entries, view_slot[0]) | (push_entry[0] & {ENTRY_W{view_arriving[0]}});
    view[1] = pick(entries, view_slot[1]) | (push_entry[0] & {ENTRY_W{view_one_in}}) |
        (push_entry[1] & {ENTRY_W{view_arriving[0]}});
    view_valid[0] = !view_arriving[0] || push_valid[0];
    if (!view_arriving[1]) begin
      view_valid[1] = 1'b1;
    end else if (view_arriving[0]) begin
      view_valid[1] = push_valid[1];
    end else begin
      view_valid[1] = push_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      view_slot[0]     <= '0;
      view_slot[1]     <= '0;
      view_arriving[0] <= 1'b1;
      view_arriving[1] <= 1'b1;
    end else begin
      view_slot[0]     <= count_next != '0 ? head_hot_next : '0;
      view_slot[1]     <= count_next >= QUEUE_CNT_W'(2) ? rotate(head_hot_next, QUEUE_PTR_W'(1)) :
          '0;
      view_arriving[0] <= count_next == '0;
      view_arriving[1] <= count_next < QUEUE_CNT_W'(2);
    end
  end

  // --------------------------------------------------------------------------
  // Spans of every queued and arriving line, in stream order
  // --------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < QUEUE_AHEAD; k++) begin
      ahead[k] = span_of(pick(entries, rotate(head_hot, QUEUE_PTR_W'(k))));
      ahead_valid[k] = k < QUEUE_DEPTH && QUEUE_CNT_W'(k) < count;
      for (int n = 0; n < 2; n++) begin
        if (k >= n && QUEUE_CNT_W'(k - n) == count && push_valid[n]) begin
          ahead[k] = span_of(push_entry[n]);
          ahead_valid[k] = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  // A flush empties the queue through count alone. The entries are not held on a flush, because
  // every slot is pushed whole before it is read again, and this keeps the late restart from AL
  // off the write enables.
  always_ff @(posedge clk) begin
    if (push_valid[0]) begin
      entries[tail] <= push_entry[0];
    end
    if (push_valid[1]) begin
      entries[tail+QUEUE_PTR_W'(1)] <= push_entry[1];
    end
    if (head_update) begin
      entries[head_next].first <= head_first;
    end
    if (skip || uncut) begin
      entries[skip_index].first <= skip_first;
    end
    if (uncut) begin
      entries[skip_index].last <= SYL_CNT_W'(LINE_SYL);
    end
    // Written after the pushes, so that it also cuts a line pushed in this cycle
    if (trim) begin
      entries[trim_index].last <= trim_last;
    end
  end

  // Count and head pointer, binary and one-hot
  assign head_load = (skip || uncut) && !trim ? QUEUE_PTR_W'(skip_drop) : QUEUE_PTR_W'(pop);

  always_comb begin
    if (rst || flush) begin
      count_next    = '0;
      head_hot_next = QUEUE_DEPTH'(1);
    end else begin
      head_hot_next = rotate(head_hot, head_load);
      if (trim) begin
        count_next = trim_keep;
      end else if (skip) begin
        count_next = count + QUEUE_CNT_W'(pushes) - QUEUE_CNT_W'(skip_drop);
      end else if (uncut) begin
        count_next = QUEUE_CNT_W'(1);
      end else begin
        count_next = count + QUEUE_CNT_W'(pushes) - QUEUE_CNT_W'(pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      count    <= '0;
      head     <= '0;
      head_hot <= QUEUE_DEPTH'(1);
    end else begin
      count    <= count_next;
      head     <= head + head_load;
      head_hot <= head_hot_next;
    end
  end

endmodule

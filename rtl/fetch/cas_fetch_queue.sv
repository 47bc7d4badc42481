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
  logic      [QUEUE_PTR_W-1:0] head_plus_one;
  logic      [            1:0] pushes;
  logic      [QUEUE_PTR_W-1:0] trim_index;
  logic      [QUEUE_PTR_W-1:0] skip_index;

  assign head_plus_one = head + QUEUE_PTR_W'(1);
  assign tail          = head + QUEUE_PTR_W'(count);
  assign pushes        = 2'(push_valid[0]) + 2'(push_valid[1]);
  assign head_next     = head + QUEUE_PTR_W'(pop);
  assign trim_index    = head_next + QUEUE_PTR_W'(trim_keep) - QUEUE_PTR_W'(1);
  assign skip_index    = head + QUEUE_PTR_W'(skip_drop);

  // --------------------------------------------------------------------------
  // Head view, queued entries first, then the lines arriving from F2
  // --------------------------------------------------------------------------
  always_comb begin
    if (count >= QUEUE_CNT_W'(1)) begin
      view[0]       = entries[head];
      view_valid[0] = 1'b1;
    end else begin
      view[0]       = push_entry[0];
      view_valid[0] = push_valid[0];
    end
    if (count >= QUEUE_CNT_W'(2)) begin
      view[1]       = entries[head_plus_one];
      view_valid[1] = 1'b1;
    end else if (count == QUEUE_CNT_W'(1)) begin
      view[1]       = push_entry[0];
      view_valid[1] = push_valid[0];
    end else begin
      view[1]       = push_entry[1];
      view_valid[1] = push_valid[1];
    end
  end

  // --------------------------------------------------------------------------
  // Spans of every queued and arriving line, in stream order
  // --------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < QUEUE_AHEAD; k++) begin
      logic [QUEUE_PTR_W-1:0] slot;
      slot = head + QUEUE_PTR_W'(k);
      ahead[k].line = entries[slot].line;
      ahead[k].first = entries[slot].first;
      ahead[k].last = entries[slot].last;
      ahead_valid[k] = k < QUEUE_DEPTH && QUEUE_CNT_W'(k) < count;
      for (int n = 0; n < 2; n++) begin
        if (k >= n && QUEUE_CNT_W'(k - n) == count && push_valid[n]) begin
          ahead[k].line  = push_entry[n].line;
          ahead[k].first = push_entry[n].first;
          ahead[k].last  = push_entry[n].last;
          ahead_valid[k] = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!flush) begin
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
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      head  <= '0;
      count <= '0;
    end else if (trim) begin
      head  <= head_next;
      count <= trim_keep;
    end else if (skip) begin
      head  <= skip_index;
      count <= count + QUEUE_CNT_W'(pushes) - QUEUE_CNT_W'(skip_drop);
    end else if (uncut) begin
      head  <= skip_index;
      count <= QUEUE_CNT_W'(1);
    end else begin
      head  <= head_next;
      count <= count + QUEUE_CNT_W'(pushes) - QUEUE_CNT_W'(pop);
    end
  end

endmodule

// ============================================================================
// cas_lbuf.sv : 64-bundle loop buffer, capture and replay
// ============================================================================
module cas_lbuf
  import cas_pkg::*;
  import cas_fetch_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst,
    input  logic                          priv,
    input  logic        [   DOMAIN_W-1:0] domain,
    input  logic                          mpu_changed,
    input  logic                          host_write,
    input  logic        [ITCM_ADDR_W-1:0] host_write_addr,
    input  logic                          flush,
    input  logic                          emit,
    input  logic                          replay,
    input  logic        [     ADDR_W-1:0] emit_pc,
    input  logic        [     ADDR_W-1:0] emit_fallthrough,
    input  logic        [     ADDR_W-1:0] emit_next_pc,
    input  logic                          emit_plain,
    input  lbuf_entry_t                   emit_entry,
    input  loop_set_t                     emit_loops,
    input  loop_set_t                     emit_loops_next,
    output logic                          hit,
    output logic        [     ADDR_W-1:0] tag_start,
    output logic        [     ADDR_W-1:0] tag_end,
    input  logic                          load_head,
    input  logic                          load_next,
    output lbuf_entry_t                   entry,
    output logic        [ LBUF_IDX_W-1:0] index,
    output logic        [ LBUF_IDX_W-1:0] last_index,
    output logic                          capturing,
    output logic                          complete
);

  localparam logic [LBUF_IDX_W-1:0] LAST_SLOT = LBUF_IDX_W'(LBUF_ENTRIES - 1);

  // --------------------------------------------------------------------------
  // Tags and capture state
  // --------------------------------------------------------------------------
  logic                         tag_priv;
  logic        [  DOMAIN_W-1:0] tag_domain;
  logic        [LBUF_IDX_W-1:0] capture_index;
  logic        [    ADDR_W-1:0] capture_pc;
  logic                         reject_valid;
  logic        [    ADDR_W-1:0] reject_start;
  logic        [    ADDR_W-1:0] reject_end;
  lbuf_entry_t                  head;

  // --------------------------------------------------------------------------
  // Invalidation
  // --------------------------------------------------------------------------
  logic        [    ADDR_W-1:0] written_pc;
  logic                         write_inside;
  logic                         invalidate;
  logic                         drop;

  assign written_pc   = {ITCM_BASE[ADDR_W-1:ITCM_ADDR_W], host_write_addr[ITCM_ADDR_W-1:2], 2'b00};
  assign write_inside = host_write && written_pc >= tag_start && written_pc < tag_end;
  assign invalidate   = mpu_changed || write_inside;

  // A host write anywhere ends a capture, because bundles captured before it may hold old code
  assign drop         = flush || mpu_changed || host_write;

  // --------------------------------------------------------------------------
  // Capture start, from the bundle at the START of an active loop
  // --------------------------------------------------------------------------
  logic                  from_fetch;
  logic      [LOOPS-1:0] at_start;
  logic      [LOOPS-1:0] at_end;
  logic                  start_loop;
  logic                  start_closing;
  loop_reg_t             start_reg;
  logic                  held;
  logic                  rejected;
  logic                  start;

  assign from_fetch = emit && !replay;

  always_comb begin
    for (int n = 0; n < LOOPS; n++) begin
      at_start[n] = emit_loops[n].active && emit_loops[n].start_pc == emit_pc &&
          emit_fallthrough <= emit_loops[n].end_pc;
      at_end[n] = emit_fallthrough == emit_loops[n].end_pc;
    end
  end

  // The inner loop wins when both loops start at the same bundle
  assign start_loop = at_start[1];
  assign start_reg = emit_loops[start_loop];
  // The bundle at START closes the new nest when it is its only bundle. The
  // tags still hold the previous nest here, so the END of the new loop is
  // taken from the loop registers.
  assign start_closing = at_end[start_loop];
  assign held = complete && tag_start == start_reg.start_pc && tag_end == start_reg.end_pc &&
      tag_priv == priv && tag_domain == domain;
  assign rejected = reject_valid && reject_start == start_reg.start_pc &&
      reject_end == start_reg.end_pc;
  assign start = from_fetch && !capturing && at_start != '0 && emit_plain && !held && !rejected &&
      !drop;

  // --------------------------------------------------------------------------
  // Capture progress
  // --------------------------------------------------------------------------
  logic take;
  logic closing;
  logic misfit;
  logic finishing;

  assign take = from_fetch && capturing && !drop;
  assign closing = emit_fallthrough == tag_end;
  assign misfit = emit_pc != capture_pc || !emit_plain || emit_fallthrough > tag_end ||
      (capture_index == LAST_SLOT && !closing);
  assign finishing = take && !misfit && closing;

  // --------------------------------------------------------------------------
  // Replay entry, on a bundle whose next pc is the START of the held nest
  // --------------------------------------------------------------------------
  logic [LOOPS-1:0] tag_match;

  always_comb begin
    for (int n = 0; n < LOOPS; n++) begin
      tag_match[n] = emit_loops_next[n].active && emit_loops_next[n].start_pc == tag_start &&
          emit_loops_next[n].end_pc == tag_end;
    end
  end

  // A capture that starts and closes on one bundle enters replay at its next loop-back
  assign hit = (complete || finishing) && !start && !drop && tag_priv == priv &&
      tag_domain == domain && emit_next_pc == tag_start && tag_match != '0;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      capturing     <= 1'b0;
      complete      <= 1'b0;
      reject_valid  <= 1'b0;
      capture_index <= '0;
      capture_pc    <= '0;
      last_index    <= '0;
      tag_start     <= '0;
      tag_end       <= '0;
      tag_priv      <= 1'b0;
      tag_domain    <= '0;
      reject_start  <= '0;
      reject_end    <= '0;
    end else if (drop) begin
      if (capturing || invalidate) begin
        complete <= 1'b0;
      end
      capturing <= 1'b0;
      if (mpu_changed || host_write) begin
        reject_valid <= 1'b0;
      end
    end else if (start) begin
      capturing  <= !start_closing;
      complete   <= start_closing;
      last_index <= '0;
      tag_start  <= start_reg.start_pc;
      tag_end    <= start_reg.end_pc;
      tag_priv   <= priv;
      tag_domain <= domain;
      capture_index <= LBUF_IDX_W'(1);
      capture_pc <= emit_fallthrough;
    end else if (take && misfit) begin
      capturing <= 1'b0;
      if (emit_pc == capture_pc) begin
        reject_valid <= 1'b1;
        reject_start <= tag_start;
        reject_end   <= tag_end;
      end
    end else if (take) begin
      capture_index <= capture_index + LBUF_IDX_W'(1);
      capture_pc    <= emit_fallthrough;
      if (closing) begin
        capturing  <= 1'b0;
        complete   <= 1'b1;
        last_index <= capture_index;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head register, the bundle at START
  // --------------------------------------------------------------------------
  lbuf_entry_t captured;

  always_comb begin
    captured      = emit_entry;
    captured.last = closing;
  end

  always_ff @(posedge clk) begin
    if (start) begin
      head      <= emit_entry;
      head.last <= start_closing;
    end
  end

  // --------------------------------------------------------------------------
  // Macro, one bundle an entry; entry 0 lives in the head register
  // --------------------------------------------------------------------------
  logic                  ram_ce;
  logic                  ram_we;
  logic [LBUF_IDX_W-1:0] ram_addr;
  logic [LBUF_RAM_W-1:0] ram_wdata;
  logic [LBUF_RAM_W-1:0] ram_rdata;
  logic                  from_head;

  assign ram_we    = take && !misfit;
  assign ram_ce    = ram_we || load_next;
  assign ram_addr  = ram_we ? capture_index : index + LBUF_IDX_W'(1);
  assign ram_wdata = LBUF_RAM_W'(captured);

  cas_ram_sp #(
      .DEPTH(LBUF_ENTRIES),
      .WIDTH(LBUF_RAM_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  logic unused_bits;
  assign unused_bits = ^{ram_rdata[LBUF_RAM_W-1:LBUF_ENTRY_W], host_write_addr[1:0],
      start_reg.count, start_reg.active, start_reg.elem, start_reg.pending, start_reg.skip};

  // --------------------------------------------------------------------------
  // Replay read stage
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      index     <= '0;
      from_head <= 1'b1;
    end else if (load_head) begin
      index     <= '0;
      from_head <= 1'b1;
    end else if (load_next) begin
      index     <= index + LBUF_IDX_W'(1);
      from_head <= 1'b0;
    end
  end

  assign entry = from_head ? head : lbuf_entry_t'(ram_rdata[LBUF_ENTRY_W-1:0]);

endmodule

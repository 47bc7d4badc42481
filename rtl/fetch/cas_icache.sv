// ============================================================================
// cas_icache.sv : instruction cache for code outside the block window
// ============================================================================
module cas_icache
  import cas_pkg::*;
  import cas_fetch_pkg::*;
#(
    parameter int SETS = IC_SETS
) (
    input  logic        clk,
    input  logic        rst,
    input  logic        core_rst,
    input  icache_ctl_t ctl,
    output icache_sts_t sts,
    output logic        changed,
    input  logic        mpu_changed,
    input  logic        mpu_drain,

    // F1 lookup, from the line fetcher's registered line address
    input  logic                   look,
    input  logic [LINE_ADDR_W-1:0] look_line,
    input  logic                   look_window,
    input  logic                   look_allow,
    input  logic                   look_priv,
    output logic                   hold,
    output logic                   pf_look,
    output logic [     ADDR_W-1:0] pf_addr,

    // F2 lines in window order, and the retry of a window with a line missing
    output logic [1:0]                  f2_cached,
    output logic [1:0]                  f2_miss,
    output logic [1:0]                  f2_error,
    output logic [1:0][ITCM_LINE_W-1:0] f2_data,
    input  logic                        f2_wait,
    input  logic [1:0]                  f2_wait_lines,
    input  logic                        f1_flush,

    cas_refill_if.cache bus
);

  // The proofs run at fewer sets, where the tag takes the bits above the set
  localparam int SET_W = $clog2(SETS);
  localparam int SET_LSB = 1;
  localparam int TAG_LSB = SET_LSB + SET_W;
  localparam int TAG_MSB = LINE_ADDR_W - 1;
  localparam int TAG_W = TAG_MSB - TAG_LSB + 1;

  // Each function reads its own field of the line address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(logic [LINE_ADDR_W-1:0] line);
    return line[SET_LSB+:SET_W];
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(logic [LINE_ADDR_W-1:0] line);
    return line[TAG_MSB:TAG_LSB];
  endfunction

  // Code is cached only outside the block window
  function automatic logic outside_window(logic [LINE_ADDR_W-1:0] line);
    return line[LINE_ADDR_W-1-:ADDR_W-WIN_ADDR_W] != '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Tags, valid bits and replacement
  // --------------------------------------------------------------------------
  logic [  IC_HALVES-1:0][IC_WAYS-1:0][SETS-1:0][TAG_W-1:0] tag_q;
  logic [  IC_HALVES-1:0][IC_WAYS-1:0][SETS-1:0]            valid_q;
  logic [  IC_HALVES-1:0][   SETS-1:0]                      lru_q;

  // --------------------------------------------------------------------------
  // Settings and invalidation, one cycle after the register write
  // --------------------------------------------------------------------------
  logic                                                     inv_all_q;
  logic                                                     inv_line_q;
  logic [LINE_ADDR_W-1:0]                                   inv_target_q;
  logic                                                     write_ctrl_q;
  logic                                                     clear_hits_q;
  logic                                                     clear_misses_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      inv_all_q      <= 1'b0;
      inv_line_q     <= 1'b0;
      write_ctrl_q   <= 1'b0;
      clear_hits_q   <= 1'b0;
      clear_misses_q <= 1'b0;
    end else begin
      inv_all_q      <= ctl.inv_all;
      inv_line_q     <= ctl.inv_line;
      write_ctrl_q   <= ctl.write_ctrl;
      clear_hits_q   <= ctl.clear_hits;
      clear_misses_q <= ctl.clear_misses;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl.inv_line) begin
      inv_target_q <= ctl.inv_addr[ADDR_W-1:5];
    end
  end

  assign changed = inv_all_q || inv_line_q || write_ctrl_q;

  logic unused_inv;
  assign unused_inv = ^ctl.inv_addr[4:0];

  // --------------------------------------------------------------------------
  // Refill slots
  // --------------------------------------------------------------------------
  logic [IC_HALVES-1:0]                  start;
  logic [IC_HALVES-1:0][LINE_ADDR_W-1:0] start_line;
  logic [IC_HALVES-1:0]                  drop;
  logic [IC_HALVES-1:0]                  slot_busy;
  logic [IC_HALVES-1:0]                  slot_full;
  logic [IC_HALVES-1:0]                  slot_dropped;
  logic [IC_HALVES-1:0]                  slot_error;
  logic [IC_HALVES-1:0][LINE_ADDR_W-1:0] slot_line;
  logic [IC_HALVES-1:0][ITCM_LINE_W-1:0] slot_buffer;

  cas_icache_refill u_refill (
      .clk        (clk),
      .rst        (rst),
      .core_rst   (core_rst),
      .start      (start),
      .start_line (start_line),
      .start_priv (look_priv),
      .drop       (drop),
      .mpu_changed(mpu_changed),
      .busy       (slot_busy),
      .full       (slot_full),
      .dropped    (slot_dropped),
      .error      (slot_error),
      .line       (slot_line),
      .buffer     (slot_buffer),
      .bus        (bus)
  );

  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      drop[h] = inv_all_q || (inv_line_q && inv_target_q[0] == 1'(h) &&
                              slot_line[h] == inv_target_q);
    end
  end

  // A full slot writes its line into the LRU way of its set, data, tag and
  // valid together, unless it was dropped or failed
  logic [IC_HALVES-1:0]            install;
  logic [IC_HALVES-1:0]            install_way;
  logic [IC_HALVES-1:0][SET_W-1:0] install_set;

  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      install_set[h] = set_of(slot_line[h]);
      install[h] = slot_full[h] && !slot_dropped[h] && !slot_error[h] && !drop[h] && !core_rst;
      if (!valid_q[h][0][install_set[h]]) begin
        install_way[h] = 1'b0;
      end else if (!valid_q[h][1][install_set[h]]) begin
        install_way[h] = 1'b1;
      end else begin
        install_way[h] = lru_q[h][install_set[h]];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Prefetch lookup, in the cycle after a demand refill started
  // --------------------------------------------------------------------------
  // F1 holds in that cycle, so the prefetch line takes its half's tag read and
  // the fetch's execute lookup.
  logic                   pf_q;
  logic                   pf_half_q;
  logic [LINE_ADDR_W-1:0] pf_line_q;
  logic                   pf_next;

  assign pf_look = pf_q;
  assign pf_addr = {pf_line_q, 5'b0};

  // --------------------------------------------------------------------------
  // Lookup of both halves
  // --------------------------------------------------------------------------
  logic [LINE_ADDR_W-1:0]                  line_next;
  logic [  IC_HALVES-1:0][LINE_ADDR_W-1:0] half_line;
  logic [  IC_HALVES-1:0]                  need;
  logic [  IC_HALVES-1:0]                  cacheable;
  logic [  IC_HALVES-1:0][    IC_WAYS-1:0] way_hit;
  logic [  IC_HALVES-1:0]                  tag_hit;
  logic [  IC_HALVES-1:0]                  in_slot;
  logic [  IC_HALVES-1:0]                  forward;
  logic [  IC_HALVES-1:0]                  conflict;
  logic [  IC_HALVES-1:0]                  ready;
  logic [  IC_HALVES-1:0]                  slot_free;
  logic [  IC_HALVES-1:0]                  demand;
  logic                                    pf_start;

  assign line_next = look_line + LINE_ADDR_W'(1);

  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      if (pf_q && pf_half_q == 1'(h)) begin
        half_line[h] = pf_line_q;
      end else begin
        half_line[h] = (look_line[0] == 1'(h)) ? look_line : line_next;
      end
      need[h]      = look && (look_window || look_line[0] == 1'(h));
      cacheable[h] = ctl.enable && outside_window(half_line[h]);
      for (int w = 0; w < IC_WAYS; w++) begin
        way_hit[h][w] = valid_q[h][w][set_of(half_line[h])] &&
            tag_q[h][w][set_of(half_line[h])] == tag_of(half_line[h]);
      end
      tag_hit[h] = way_hit[h] != '0;
      in_slot[h]   = slot_busy[h] && slot_line[h] == half_line[h] &&
          !(slot_full[h] && slot_dropped[h]);
      forward[h] = slot_full[h] && !slot_dropped[h] && slot_line[h] == half_line[h];
      // The macros of a half that installs are busy, so a hit there retries
      conflict[h] = install[h] && tag_hit[h];
      ready[h] = forward[h] || (tag_hit[h] && !conflict[h]);
      slot_free[h] = !slot_busy[h] || slot_full[h];
      demand[h]    = need[h] && cacheable[h] && look_allow && !tag_hit[h] && !in_slot[h] &&
          slot_free[h] && !mpu_drain;
    end
  end

  // No refill starts while an MPU write drains, so a promised MPU write finds
  // no refill pending
  assign pf_start = pf_q && cacheable[pf_half_q] && look_allow && !tag_hit[pf_half_q] &&
      !in_slot[pf_half_q] && slot_free[pf_half_q] && !mpu_drain;

  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      start[h]      = demand[h] || (pf_start && pf_half_q == 1'(h));
      start_line[h] = half_line[h];
    end
  end

  // One line of next-line prefetch behind a demand for a single line
  assign pf_next = look && !look_window && demand[look_line[0]];

  always_ff @(posedge clk) begin
    if (rst || core_rst) begin
      pf_q <= 1'b0;
    end else begin
      pf_q <= pf_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pf_next) begin
      pf_half_q <= !look_line[0];
      pf_line_q <= line_next;
    end
  end

  // --------------------------------------------------------------------------
  // Array state
  // --------------------------------------------------------------------------
  logic [  SET_W-1:0] inv_set;
  logic [IC_WAYS-1:0] inv_way;

  assign inv_set = set_of(inv_target_q);

  always_comb begin
    for (int w = 0; w < IC_WAYS; w++) begin
      inv_way[w] = inv_line_q && valid_q[inv_target_q[0]][w][inv_set] &&
          tag_q[inv_target_q[0]][w][inv_set] == tag_of(inv_target_q);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || core_rst || inv_all_q) begin
      valid_q <= '0;
    end else begin
      for (int w = 0; w < IC_WAYS; w++) begin
        if (inv_way[w]) begin
          valid_q[inv_target_q[0]][w][inv_set] <= 1'b0;
        end
      end
      for (int h = 0; h < IC_HALVES; h++) begin
        if (install[h]) begin
          valid_q[h][install_way[h]][install_set[h]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < IC_HALVES; h++) begin
      if (install[h]) begin
        tag_q[h][install_way[h]][install_set[h]] <= tag_of(slot_line[h]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      lru_q <= '0;
    end else begin
      for (int h = 0; h < IC_HALVES; h++) begin
        if (install[h]) begin
          lru_q[h][install_set[h]] <= !install_way[h];
        end else if (need[h] && cacheable[h] && ready[h] && !forward[h]) begin
          lru_q[h][set_of(half_line[h])] <= !way_hit[h][1];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Data macros, one a way and half
  // --------------------------------------------------------------------------
  logic [IC_HALVES-1:0][IC_WAYS-1:0]                  ram_ce;
  logic [IC_HALVES-1:0][IC_WAYS-1:0]                  ram_we;
  logic [IC_HALVES-1:0][IC_WAYS-1:0][      SET_W-1:0] ram_addr;
  logic [IC_HALVES-1:0][IC_WAYS-1:0][ITCM_LINE_W-1:0] ram_rdata;

  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      for (int w = 0; w < IC_WAYS; w++) begin
        ram_we[h][w]   = install[h] && install_way[h] == 1'(w);
        ram_ce[h][w]   = ram_we[h][w] || (need[h] && cacheable[h] && !install[h]);
        ram_addr[h][w] = install[h] ? install_set[h] : set_of(half_line[h]);
      end
    end
  end

  for (genvar h = 0; h < IC_HALVES; h++) begin : g_half
    for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
      cas_ram_sp #(
          .DEPTH(SETS),
          .WIDTH(ITCM_LINE_W)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_ce[h][w]),
          .we   (ram_we[h][w]),
          .addr (ram_addr[h][w]),
          .wdata(slot_buffer[h]),
          .rdata(ram_rdata[h][w])
      );
    end
  end

  // --------------------------------------------------------------------------
  // F2 select, from registers only
  // --------------------------------------------------------------------------
  logic                 f2_odd_q;
  logic [IC_HALVES-1:0] f2_cached_q;
  logic [IC_HALVES-1:0] f2_ready_q;
  logic [IC_HALVES-1:0] f2_way_q;
  logic [IC_HALVES-1:0] f2_forward_q;
  logic [IC_HALVES-1:0] f2_error_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      f2_cached_q <= '0;
    end else if (look) begin
      f2_cached_q <= need & cacheable;
    end
  end

  always_ff @(posedge clk) begin
    if (look) begin
      f2_odd_q <= look_line[0];
      for (int h = 0; h < IC_HALVES; h++) begin
        f2_ready_q[h]   <= ready[h];
        f2_way_q[h]     <= way_hit[h][1];
        f2_forward_q[h] <= forward[h];
        f2_error_q[h]   <= forward[h] && slot_error[h];
      end
    end
  end

  logic [IC_HALVES-1:0][ITCM_LINE_W-1:0] half_data;

  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      if (f2_forward_q[h]) begin
        half_data[h] = slot_buffer[h];
      end else begin
        half_data[h] = ram_rdata[h][f2_way_q[h]];
      end
    end
    for (int k = 0; k < 2; k++) begin
      logic half;
      half         = f2_odd_q ^ 1'(k);
      f2_cached[k] = f2_cached_q[half];
      f2_miss[k]   = f2_cached_q[half] && !f2_ready_q[half];
      f2_error[k]  = f2_cached_q[half] && f2_error_q[half];
      f2_data[k]   = half_data[half];
    end
  end

  // --------------------------------------------------------------------------
  // Wait on a refill
  // --------------------------------------------------------------------------
  // After a retry on a missing line, F1 waits until that half's slot has its
  // line or is free, and then looks the window up again.
  logic [IC_HALVES-1:0] await_q;
  logic [IC_HALVES-1:0] wait_halves;

  always_comb begin
    for (int h = 0; h < IC_HALVES; h++) begin
      wait_halves[h] = (f2_wait_lines[0] && f2_odd_q == 1'(h)) ||
          (f2_wait_lines[1] && f2_odd_q != 1'(h));
    end
  end

  always_ff @(posedge clk) begin
    if (rst || core_rst || f1_flush) begin
      await_q <= '0;
    end else if (f2_wait) begin
      await_q <= wait_halves;
    end else if (look) begin
      await_q <= '0;
    end
  end

  always_comb begin
    hold = pf_q;
    for (int h = 0; h < IC_HALVES; h++) begin
      if (await_q[h] && slot_busy[h] && !slot_full[h]) begin
        hold = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // The events of a cycle are registered and added in the next, which keeps
  // the 32-bit adds off the lookup paths.
  logic [1:0] hit_count;
  logic [1:0] start_count;
  logic [1:0] hit_count_q;
  logic [1:0] start_count_q;

  always_comb begin
    hit_count   = '0;
    start_count = '0;
    for (int h = 0; h < IC_HALVES; h++) begin
      hit_count   = hit_count + 2'(need[h] && cacheable[h] && tag_hit[h]);
      start_count = start_count + 2'(start[h]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hit_count_q   <= '0;
      start_count_q <= '0;
    end else begin
      hit_count_q   <= hit_count;
      start_count_q <= start_count;
    end
  end

  logic [IC_COUNT_W-1:0] hits_q;
  logic [IC_COUNT_W-1:0] misses_q;

  always_ff @(posedge clk) begin
    if (rst || clear_hits_q) begin
      hits_q <= '0;
    end else if (IC_COUNT_W'(hit_count_q) <= ~hits_q) begin
      hits_q <= hits_q + IC_COUNT_W'(hit_count_q);
    end else begin
      hits_q <= '1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear_misses_q) begin
      misses_q <= '0;
    end else if (IC_COUNT_W'(start_count_q) <= ~misses_q) begin
      misses_q <= misses_q + IC_COUNT_W'(start_count_q);
    end else begin
      misses_q <= '1;
    end
  end

  assign sts.hits   = hits_q;
  assign sts.misses = misses_q;

endmodule

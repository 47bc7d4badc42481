// ============================================================================
// cas_icache_track.sv : cache line contents against its refills
// ============================================================================
// Follows one line through its refills and invalidations. A clean refill of
// the line read on the bus and not covered by a later invalidation sets the
// expected contents, and an invalidation or a core reset clears them. Every
// line that F2 takes from the cache, hit or forward, must match them. The
// properties are one clocked expression each, so the proof and the simulator
// read the same text.
module cas_icache_track
  import cas_pkg::*;
  import cas_fetch_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst,
    input logic                                    core_rst,
    input logic [LINE_ADDR_W-1:0]                  track,
    input logic                                    inv_all,
    input logic                                    inv_line,
    input logic [     ADDR_W-1:0]                  inv_addr,
    input logic                                    look,
    input logic [LINE_ADDR_W-1:0]                  look_line,
    input logic                                    look_window,
    input logic                                    ar_valid,
    input logic                                    ar_ready,
    input logic [     ADDR_W-1:0]                  ar_addr,
    input logic                                    r_valid,
    input logic [           63:0]                  r_data,
    input logic                                    r_last,
    input logic                                    r_err,
    input logic [            1:0]                  f2_cached,
    input logic [            1:0]                  f2_miss,
    input logic [            1:0]                  f2_error,
    input logic [            1:0][ITCM_LINE_W-1:0] f2_data
);

  // --------------------------------------------------------------------------
  // Invalidations, taking effect one cycle after their pulse
  // --------------------------------------------------------------------------
  logic inv_all_q;
  logic inv_line_q;
  logic [LINE_ADDR_W-1:0] inv_target_q;
  logic covers;

  always_ff @(posedge clk) begin
    if (rst) begin
      inv_all_q  <= 1'b0;
      inv_line_q <= 1'b0;
    end else begin
      inv_all_q  <= inv_all;
      inv_line_q <= inv_line;
    end
    if (inv_line) inv_target_q <= inv_addr[ADDR_W-1:5];
  end

  assign covers = core_rst || inv_all_q || (inv_line_q && inv_target_q == track);

  // --------------------------------------------------------------------------
  // Reads on the bus, two at most and in order
  // --------------------------------------------------------------------------
  logic [            1:0] reads_q;
  logic [            1:0] mine_q;
  logic [            1:0] covered_q;
  logic [            1:0] failed_q;
  logic [            1:0] beat_q;
  logic [ITCM_LINE_W-1:0] capture_q;
  logic                   take;
  logic                   done;
  logic [ITCM_LINE_W-1:0] line_data;

  assign take = ar_valid && ar_ready;
  assign done = r_valid && r_last;

  always_comb begin
    line_data = capture_q;
    line_data[beat_q*64+:64] = r_data;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reads_q   <= '0;
      mine_q    <= '0;
      covered_q <= '0;
      failed_q  <= '0;
      beat_q    <= '0;
    end else begin
      logic [1:0] mine;
      logic [1:0] covered;
      logic [1:0] failed;
      mine    = mine_q;
      covered = covered_q | (covers ? mine_q : 2'b00);
      failed  = failed_q;
      if (r_valid && r_err) failed[0] = 1'b1;
      if (done) begin
        mine    = {1'b0, mine[1]};
        covered = {1'b0, covered[1]};
        failed  = {1'b0, failed[1]};
      end
      if (take) begin
        mine[reads_q - 2'(done)]    = ar_addr[ADDR_W-1:5] == track;
        covered[reads_q - 2'(done)] = covers;
        failed[reads_q - 2'(done)]  = 1'b0;
      end
      mine_q    <= mine;
      covered_q <= covered;
      failed_q  <= failed;
      reads_q   <= reads_q + 2'(take) - 2'(done);
      if (done) beat_q <= '0;
      else if (r_valid) beat_q <= beat_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && mine_q[0]) capture_q <= line_data;
  end

  // --------------------------------------------------------------------------
  // Expected contents of the line
  // --------------------------------------------------------------------------
  logic                   exp_valid_q;
  logic [ITCM_LINE_W-1:0] exp_data_q;
  logic                   fill;

  assign fill = done && mine_q[0] && !covered_q[0] && !failed_q[0] && !r_err && !covers;

  always_ff @(posedge clk) begin
    if (rst) begin
      exp_valid_q <= 1'b0;
    end else if (covers) begin
      exp_valid_q <= 1'b0;
    end else if (fill) begin
      exp_valid_q <= 1'b1;
    end
    if (fill) exp_data_q <= line_data;
  end

  // --------------------------------------------------------------------------
  // Lookups of the line and what F2 takes
  // --------------------------------------------------------------------------
  logic [            1:0] f2_mine_q;
  logic                   f2_exp_valid_q;
  logic [ITCM_LINE_W-1:0] f2_exp_data_q;
  logic [            1:0] mine_line;

  assign mine_line[0] = look_line == track;
  assign mine_line[1] = look_window && look_line + LINE_ADDR_W'(1) == track;

  always_ff @(posedge clk) begin
    if (rst) begin
      f2_mine_q <= '0;
    end else if (look) begin
      f2_mine_q <= mine_line;
    end
    if (look) begin
      f2_exp_valid_q <= exp_valid_q;
      f2_exp_data_q  <= exp_data_q;
    end
  end

  logic [1:0] taken;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      taken[k] = f2_mine_q[k] && f2_cached[k] && !f2_miss[k] && !f2_error[k];
    end
  end

  // A line taken from the cache is the contents of its last clean refill
  // that no invalidation covered
  a_taken_valid :
  assert property (@(posedge clk) rst || taken == '0 || f2_exp_valid_q);

  a_taken_data_0 :
  assert property (@(posedge clk) rst || !taken[0] || f2_data[0] == f2_exp_data_q);

  a_taken_data_1 :
  assert property (@(posedge clk) rst || !taken[1] || f2_data[1] == f2_exp_data_q);

`ifndef FORMAL
  // Exercise counts for the simulation copy
  int count_taken;
  int count_fill;
  int count_cover;

  initial begin
    count_taken = 0;
    count_fill  = 0;
    count_cover = 0;
  end

  always @(posedge clk) begin
    if (!rst && taken != '0) count_taken++;
    if (!rst && fill) count_fill++;
    if (!rst && covers && (exp_valid_q || mine_q != '0)) count_cover++;
  end

  final begin
    $display("SVA-HITS cas_icache line_taken %0d", count_taken);
    $display("SVA-HITS cas_icache clean_refill %0d", count_fill);
    $display("SVA-HITS cas_icache invalidation %0d", count_cover);
  end
`endif

endmodule

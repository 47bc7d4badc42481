// ============================================================================
// cas_icache_prop.sv : instruction cache proof harness at two sets
// ============================================================================
module cas_icache_prop
  import cas_pkg::*;
  import cas_fetch_pkg::*;
(
    input logic                          clk,
    input logic                          rst,
    input logic                          core_rst,
    input icache_ctl_t                   ctl,
    input logic                          mpu_changed,
    input logic                          mpu_drain,
    input logic                          look,
    input logic        [LINE_ADDR_W-1:0] look_line,
    input logic                          look_window,
    input logic                          look_allow,
    input logic                          look_priv,
    input logic                          f2_wait,
    input logic        [            1:0] f2_wait_lines,
    input logic                          f1_flush,
    input logic                          ar_ready,
    input logic                          r_valid,
    input logic        [           63:0] r_data,
    input logic                          r_last,
    input logic                          r_err,
    input logic        [LINE_ADDR_W-1:0] track
);

  localparam int SETS = 2;

  // --------------------------------------------------------------------------
  // Cache
  // --------------------------------------------------------------------------
  icache_sts_t                               sts;
  logic                                      changed;
  logic                                      hold;
  logic                                      pf_look;
  logic        [ADDR_W-1:0]                  pf_addr;
  logic        [       1:0]                  f2_cached;
  logic        [       1:0]                  f2_miss;
  logic        [       1:0]                  f2_error;
  logic        [       1:0][ITCM_LINE_W-1:0] f2_data;

  cas_refill_if bus ();

  assign bus.ar_ready = ar_ready;
  assign bus.r_valid  = r_valid;
  assign bus.r_data   = r_data;
  assign bus.r_last   = r_last;
  assign bus.r_err    = r_err;

  cas_icache #(
      .SETS(SETS)
  ) u_icache (
      .clk          (clk),
      .rst          (rst),
      .core_rst     (core_rst),
      .ctl          (ctl),
      .sts          (sts),
      .changed      (changed),
      .mpu_changed  (mpu_changed),
      .mpu_drain    (mpu_drain),
      .look         (look),
      .look_line    (look_line),
      .look_window  (look_window),
      .look_allow   (look_allow),
      .look_priv    (look_priv),
      .hold         (hold),
      .pf_look      (pf_look),
      .pf_addr      (pf_addr),
      .f2_cached    (f2_cached),
      .f2_miss      (f2_miss),
      .f2_error     (f2_error),
      .f2_data      (f2_data),
      .f2_wait      (f2_wait),
      .f2_wait_lines(f2_wait_lines),
      .f1_flush     (f1_flush),
      .bus          (bus)
  );

  // The replacement task checks only the victim choice of cas_icache_lru, so
  // it runs without the line tracker and with the data left out
`ifndef CAS_LRU_ONLY
  cas_icache_track u_track (
      .clk        (clk),
      .rst        (rst),
      .core_rst   (core_rst),
      .track      (track),
      .inv_all    (ctl.inv_all),
      .inv_line   (ctl.inv_line),
      .inv_addr   (ctl.inv_addr),
      .look       (look),
      .look_line  (look_line),
      .look_window(look_window),
      .ar_valid   (bus.ar_valid),
      .ar_ready   (bus.ar_ready),
      .ar_addr    (bus.ar_addr),
      .r_valid    (r_valid),
      .r_data     (r_data),
      .r_last     (r_last),
      .r_err      (r_err),
      .f2_cached  (f2_cached),
      .f2_miss    (f2_miss),
      .f2_error   (f2_error),
      .f2_data    (f2_data)
  );
`else
  m_no_data :
  assume property (@(posedge clk) r_data == '0);
`endif

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // Lines are drawn from 16 external lines, so that four tags meet in each
  // set and half. The slave answers only reads it has taken, four beats each
  // or fewer ending in an error, and the fetcher never looks while held. Only
  // the low four bits of a beat are free, which leaves every line of the pool
  // its own contents at a size the solver takes.
  logic                   first_q = 1'b1;
  logic [LINE_ADDR_W-1:0] track_q;
  logic [            2:0] reads_q;
  logic [            1:0] beat_q;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    track_q <= track;
    if (rst) begin
      reads_q <= '0;
      beat_q  <= '0;
    end else begin
      reads_q <= reads_q + 3'(bus.ar_valid && ar_ready) - 3'(r_valid && r_last);
      if (r_valid && r_last) beat_q <= '0;
      else if (r_valid) beat_q <= beat_q + 2'd1;
    end
  end

  function automatic logic in_pool(logic [LINE_ADDR_W-1:0] line);
    return line[LINE_ADDR_W-1] && line[LINE_ADDR_W-2:4] == '0;
  endfunction

  m_reset :
  assume property (@(posedge clk) !first_q || rst);
  m_track_fixed :
  assume property (@(posedge clk) first_q || track == track_q);
  m_track_pool :
  assume property (@(posedge clk) in_pool(track));
  m_look_pool :
  assume property (@(posedge clk) in_pool(look_line));
  m_inv_pool :
  assume property (@(posedge clk) in_pool(ctl.inv_addr[ADDR_W-1:5]));
  m_no_look_held :
  assume property (@(posedge clk) !(look && hold));
  m_enabled :
  assume property (@(posedge clk) ctl.enable);
  m_data_taken :
  assume property (@(posedge clk) !r_valid || reads_q != '0);
  m_last_beat :
  assume property (@(posedge clk) !r_valid || beat_q != 2'd3 || r_last);
  m_narrow_data :
  assume property (@(posedge clk) r_data[63:4] == '0);
  m_early_last :
  assume property (@(posedge clk) !(r_valid && r_last) || beat_q == 2'd3 || r_err);

  logic unused;
  assign unused = ^{sts, changed, pf_addr};

endmodule

// ============================================================================
// cas_axi_slave.sv : host AXI4 slave channels and beat merge
// ============================================================================
module cas_axi_slave
  import cas_sys_pkg::*;
(
    input logic clk,
    input logic rst,

    // Host AXI4 slave
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [          31:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [          31:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // Beat stream to the access pipeline
    output host_beat_t beat,
    output logic       beat_valid,
    input  logic       beat_ready,

    // Completed beats, in stream order
    input host_done_t done,
    input logic       done_valid
);

  localparam int BEATS_W = 9;
  localparam int R_DEPTH = 4;
  localparam int R_COUNT_W = $clog2(R_DEPTH) + 1;
  localparam int W_DEPTH = 2;
  localparam int WRAP_W = 7;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } w_entry_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    axi_resp_e             resp;
    logic                  last;
  } r_entry_t;

  // --------------------------------------------------------------------------
  // Burst rules
  // --------------------------------------------------------------------------
  function automatic logic burst_illegal(input logic [1:0] addr_low, input logic [7:0] len,
                                         input logic [2:0] size, input logic [1:0] burst);
    logic wrap_len_ok;
    logic wrap_aligned;
    wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    wrap_aligned = (size == 3'd0) || (size == 3'd1 && !addr_low[0]) ||
        (size == 3'd2 && addr_low == 2'b00);
    return (size > 3'(MAX_SIZE)) ||
        (burst == BURST_RSVD) ||
        (burst == BURST_WRAP && !(wrap_len_ok && wrap_aligned)) ||
        (burst == BURST_FIXED && len > 8'd15);
  endfunction

  function automatic logic [HOST_ADDR_W-1:0] next_addr(
      input logic [HOST_ADDR_W-1:0] addr, input logic [3:0] wrap_len, input logic [2:0] size,
      input logic [1:0] burst);
    logic [            1:0] shift;
    logic [HOST_ADDR_W-1:0] step;
    logic [HOST_ADDR_W-1:0] aligned;
    logic [     WRAP_W-1:0] wrap_mask;
    logic [HOST_ADDR_W-1:0] wrap_mask_wide;
    shift          = (size > 3'(MAX_SIZE)) ? 2'd2 : size[1:0];
    step           = HOST_ADDR_W'(1) << shift;
    aligned        = addr & ~(step - 1'b1);
    wrap_mask      = ((WRAP_W'(wrap_len) + 1'b1) << shift) - 1'b1;
    wrap_mask_wide = HOST_ADDR_W'(wrap_mask);
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP:  return (addr & ~wrap_mask_wide) | ((addr + step) & wrap_mask_wide);
      default:     return aligned + step;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Write address state
  // --------------------------------------------------------------------------
  logic                        write_busy;
  logic      [HOST_ADDR_W-1:0] write_addr;
  logic      [            3:0] write_wrap_len;
  logic      [            2:0] write_size;
  logic      [            1:0] write_burst;
  logic      [   AXI_ID_W-1:0] write_id;
  logic                        write_illegal;
  logic      [    BEATS_W-1:0] write_pop_left;
  logic      [    BEATS_W-1:0] write_accept_left;
  axi_resp_e                   write_resp_acc;
  logic                        aw_fire;
  logic                        w_fire;

  assign s_axi_awready = !rst && !write_busy && !s_axi_bvalid;
  assign aw_fire       = s_axi_awvalid && s_axi_awready;

  // --------------------------------------------------------------------------
  // Write data FIFO
  // --------------------------------------------------------------------------
  w_entry_t w_head;
  logic     w_empty;
  logic     w_full;
  logic     w_pop;

  assign s_axi_wready = !rst && write_busy && (write_accept_left != '0) && !w_full;
  assign w_fire       = s_axi_wvalid && s_axi_wready;

  cas_sys_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (w_fire),
      .push_data({s_axi_wdata, s_axi_wstrb}),
      .pop      (w_pop),
      .pop_data (w_head),
      .empty    (w_empty),
      .full     (w_full)
  );

  // --------------------------------------------------------------------------
  // Read address state
  // --------------------------------------------------------------------------
  logic                   read_active;
  logic [HOST_ADDR_W-1:0] read_addr;
  logic [            3:0] read_wrap_len;
  logic [            2:0] read_size;
  logic [            1:0] read_burst;
  logic [   AXI_ID_W-1:0] read_id;
  logic                   read_illegal;
  logic [    BEATS_W-1:0] read_left;
  logic [  R_COUNT_W-1:0] read_outstanding;
  logic                   ar_fire;
  logic                   r_fire;

  assign s_axi_arready = !rst && !read_active;
  assign ar_fire       = s_axi_arvalid && s_axi_arready;

  // --------------------------------------------------------------------------
  // Beat merge
  // --------------------------------------------------------------------------
  logic write_avail;
  logic read_avail;
  logic pick_write;
  logic prefer_write;
  logic beat_fire;

  assign write_avail = write_busy && !w_empty && (write_pop_left != '0);
  assign read_avail  = read_active && (read_outstanding < R_COUNT_W'(R_DEPTH));
  assign pick_write  = write_avail && (!read_avail || prefer_write);
  assign beat_valid  = write_avail || read_avail;
  assign beat_fire   = beat_valid && beat_ready;
  assign w_pop       = beat_fire && pick_write;

  always_comb begin
    if (pick_write) begin
      beat.we      = 1'b1;
      beat.addr    = write_addr;
      beat.lanes   = beat_lanes(write_addr[1:0], write_size);
      beat.strb    = w_head.strb;
      beat.wdata   = w_head.data;
      beat.illegal = write_illegal;
      beat.last    = (write_pop_left == BEATS_W'(1));
      beat.id      = write_id;
    end else begin
      beat.we      = 1'b0;
      beat.addr    = read_addr;
      beat.lanes   = beat_lanes(read_addr[1:0], read_size);
      beat.strb    = '0;
      beat.wdata   = '0;
      beat.illegal = read_illegal;
      beat.last    = (read_left == BEATS_W'(1));
      beat.id      = read_id;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      prefer_write <= 1'b0;
    end else if (beat_fire) begin
      prefer_write <= !pick_write;
    end
  end

  // --------------------------------------------------------------------------
  // Write burst sequencing
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      write_busy        <= 1'b0;
      write_addr        <= '0;
      write_wrap_len    <= '0;
      write_size        <= '0;
      write_burst       <= '0;
      write_id          <= '0;
      write_illegal     <= 1'b0;
      write_pop_left    <= '0;
      write_accept_left <= '0;
    end else begin
      if (aw_fire) begin
        write_busy <= 1'b1;
        write_addr <= s_axi_awaddr[HOST_ADDR_W-1:0];
        write_wrap_len <= s_axi_awlen[3:0];
        write_size <= s_axi_awsize;
        write_burst <= s_axi_awburst;
        write_id <= s_axi_awid;
        write_illegal <= burst_illegal(s_axi_awaddr[1:0], s_axi_awlen, s_axi_awsize, s_axi_awburst);
        write_pop_left <= BEATS_W'(s_axi_awlen) + 1'b1;
        write_accept_left <= BEATS_W'(s_axi_awlen) + 1'b1;
      end

      if (w_fire) begin
        write_accept_left <= write_accept_left - 1'b1;
      end

      if (w_pop) begin
        write_addr     <= next_addr(write_addr, write_wrap_len, write_size, write_burst);
        write_pop_left <= write_pop_left - 1'b1;
      end

      if (done_valid && done.we && done.last) begin
        write_busy <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write response
  // --------------------------------------------------------------------------
  logic bvalid_q;

  // No response is offered while the port is in reset
  assign s_axi_bvalid = bvalid_q && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_resp_acc <= RESP_OKAY;
      bvalid_q       <= 1'b0;
      s_axi_bresp    <= RESP_OKAY;
      s_axi_bid      <= '0;
    end else begin
      if (s_axi_bvalid && s_axi_bready) begin
        bvalid_q <= 1'b0;
      end

      if (done_valid && done.we) begin
        if (done.last) begin
          write_resp_acc <= RESP_OKAY;
          bvalid_q       <= 1'b1;
          s_axi_bresp    <= resp_merge(write_resp_acc, done.resp);
          s_axi_bid      <= done.id;
        end else begin
          write_resp_acc <= resp_merge(write_resp_acc, done.resp);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read burst sequencing
  // --------------------------------------------------------------------------
  logic read_beat_fire;

  assign read_beat_fire = beat_fire && !pick_write;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_active      <= 1'b0;
      read_addr        <= '0;
      read_wrap_len    <= '0;
      read_size        <= '0;
      read_burst       <= '0;
      read_id          <= '0;
      read_illegal     <= 1'b0;
      read_left        <= '0;
      read_outstanding <= '0;
    end else begin
      if (ar_fire) begin
        read_active   <= 1'b1;
        read_addr     <= s_axi_araddr[HOST_ADDR_W-1:0];
        read_wrap_len <= s_axi_arlen[3:0];
        read_size     <= s_axi_arsize;
        read_burst    <= s_axi_arburst;
        read_id       <= s_axi_arid;
        read_illegal  <= burst_illegal(s_axi_araddr[1:0], s_axi_arlen, s_axi_arsize, s_axi_arburst);
        read_left     <= BEATS_W'(s_axi_arlen) + 1'b1;
      end

      if (read_beat_fire) begin
        read_addr <= next_addr(read_addr, read_wrap_len, read_size, read_burst);
        read_left <= read_left - 1'b1;
        if (read_left == BEATS_W'(1)) begin
          read_active <= 1'b0;
        end
      end

      if (read_beat_fire && !r_fire) begin
        read_outstanding <= read_outstanding + 1'b1;
      end else if (r_fire && !read_beat_fire) begin
        read_outstanding <= read_outstanding - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data FIFO
  // --------------------------------------------------------------------------
  r_entry_t r_push_entry;
  r_entry_t r_head;
  logic     r_empty;
  logic     r_full;

  assign r_push_entry = '{id: done.id, data: done.rdata, resp: done.resp, last: done.last};
  assign r_fire       = s_axi_rvalid && s_axi_rready;

  cas_sys_fifo #(
      .WIDTH($bits(r_entry_t)),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (done_valid && !done.we),
      .push_data(r_push_entry),
      .pop      (r_fire),
      .pop_data (r_head),
      .empty    (r_empty),
      .full     (r_full)
  );

  // No response is offered while the port is in reset
  assign s_axi_rvalid = !r_empty && !rst;
  assign s_axi_rid    = r_head.id;
  assign s_axi_rdata  = r_head.data;
  assign s_axi_rresp  = r_head.resp;
  assign s_axi_rlast  = r_head.last;

  // wlast is not needed because the burst length sets the beat count
  logic unused_inputs;
  assign unused_inputs = ^{s_axi_awaddr[31:HOST_ADDR_W], s_axi_araddr[31:HOST_ADDR_W],
                           s_axi_wlast, r_full};

endmodule

// ============================================================================
// cas_dma_chk.sv : DMA system port, DTCM port and pending assertions
// ============================================================================
module cas_dma_chk
  import cas_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M
) (
    input logic                                   clk,
    input logic                                   rst_in,
    // System port
    input logic                                   ar_valid,
    input logic                                   ar_ready,
    input logic [    ADDR_W-1:0]                  ar_addr,
    input logic [  SYS_ID_W-1:0]                  ar_id,
    input logic [           2:0]                  ar_len,
    input logic                                   r_valid,
    input logic [  SYS_ID_W-1:0]                  r_id,
    input logic                                   r_last,
    input logic                                   aw_valid,
    input logic                                   aw_ready,
    input logic [    ADDR_W-1:0]                  aw_addr,
    input logic [  SYS_ID_W-1:0]                  aw_id,
    input logic [           2:0]                  aw_len,
    input logic                                   w_valid,
    input logic                                   w_ready,
    input logic [          63:0]                  w_data,
    input logic                                   w_last,
    input logic                                   b_valid,
    input logic [  SYS_ID_W-1:0]                  b_id,
    // DTCM port
    input logic                                   dtcm_req,
    input logic                                   dtcm_gnt,
    input logic [DTCM_BANKS-1:0]                  dtcm_bank_sel,
    input logic [DTCM_BANKS-1:0][      ROW_W-1:0] dtcm_row,
    input logic [DTCM_BANKS-1:0][DTCM_HALVES-1:0] dtcm_rd,
    input logic [DTCM_BANKS-1:0][           63:0] dtcm_wdata,
    input logic                                   pending,
    input logic                                   lookup_valid,
    input logic [           3:0]                  done,
    input logic [           3:0]                  err
);

  // --------------------------------------------------------------------------
  // Reset gate
  // --------------------------------------------------------------------------
  logic rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (),
      .rst   (rst)
  );

  localparam int MAX_OUT = 8;
  localparam int COUNT_W = 5;

  // --------------------------------------------------------------------------
  // Outstanding bursts per channel
  // --------------------------------------------------------------------------
  logic [        3:0][COUNT_W-1:0] reads_q;
  logic [        3:0][COUNT_W-1:0] writes_q;
  logic [COUNT_W-1:0]              reads_total;
  logic [COUNT_W-1:0]              writes_total;

  always_ff @(posedge clk) begin
    if (rst) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      for (int c = 0; c < 4; c++) begin
        reads_q[c] <= reads_q[c] + COUNT_W'(ar_valid && ar_ready && ar_id == SYS_ID_W'(c)) -
            COUNT_W'(r_valid && r_last && r_id == SYS_ID_W'(c));
        writes_q[c] <= writes_q[c] + COUNT_W'(aw_valid && aw_ready && aw_id == SYS_ID_W'(c)) -
            COUNT_W'(b_valid && b_id == SYS_ID_W'(c));
      end
    end
  end

  always_comb begin
    reads_total  = '0;
    writes_total = '0;
    for (int c = 0; c < 4; c++) begin
      reads_total  = reads_total + reads_q[c];
      writes_total = writes_total + writes_q[c];
    end
  end

  a_reads_limit :
  assert property (@(posedge clk) disable iff (rst) reads_total <= COUNT_W'(MAX_OUT))
  else $error("%0d reads outstanding", reads_total);

  a_writes_limit :
  assert property (@(posedge clk) disable iff (rst) writes_total <= COUNT_W'(MAX_OUT))
  else $error("%0d writes outstanding", writes_total);

  // The engine's IDs are its channels, and no other ID reaches it
  a_channel_ids :
  assert property (@(posedge clk) disable iff (rst)
    !(ar_valid && ar_id[2]) && !(aw_valid && aw_id[2]) && !(r_valid && r_id[2]) &&
    !(b_valid && b_id[2]))
  else $error("system-bus ID outside the channels");

  a_read_data_expected :
  assert property (@(posedge clk) disable iff (rst) r_valid |-> reads_q[r_id[1:0]] != '0)
  else $error("read data for channel %0d with no read outstanding", r_id);

  a_write_response_expected :
  assert property (@(posedge clk) disable iff (rst) b_valid |-> writes_q[b_id[1:0]] != '0)
  else $error("write response for channel %0d with no write outstanding", b_id);

  // --------------------------------------------------------------------------
  // Burst shape
  // --------------------------------------------------------------------------
  a_read_in_block :
  assert property (@(posedge clk) disable iff (rst)
      ar_valid |-> ar_addr[2:0] == '0 && {1'b0, ar_addr[5:3]} + {1'b0, ar_len} <= 4'd7)
  else $error("read burst at %h of %0d beats crosses 64 bytes", ar_addr, ar_len + 1);

  a_write_in_block :
  assert property (@(posedge clk) disable iff (rst)
      aw_valid |-> aw_addr[2:0] == '0 && {1'b0, aw_addr[5:3]} + {1'b0, aw_len} <= 4'd7)
  else $error("write burst at %h of %0d beats crosses 64 bytes", aw_addr, aw_len + 1);

  a_read_outside_window :
  assert property (@(posedge clk) disable iff (rst) ar_valid |-> ar_addr >= WIN_SIZE)
  else $error("read burst inside the block window at %h", ar_addr);

  a_write_outside_window :
  assert property (@(posedge clk) disable iff (rst) aw_valid |-> aw_addr >= WIN_SIZE)
  else $error("write burst inside the block window at %h", aw_addr);

  // --------------------------------------------------------------------------
  // Handshakes hold until taken
  // --------------------------------------------------------------------------
  a_ar_held :
  assert property (@(posedge clk) disable iff (rst) ar_valid && !ar_ready |=> ar_valid && $stable(
      {ar_addr, ar_id, ar_len}
  ))
  else $error("read request changed before it was taken");

  a_aw_held :
  assert property (@(posedge clk) disable iff (rst) aw_valid && !aw_ready |=> aw_valid && $stable(
      {aw_addr, aw_id, aw_len}
  ))
  else $error("write request changed before it was taken");

  a_w_held :
  assert property (@(posedge clk) disable iff (rst) w_valid && !w_ready |=> w_valid && $stable(
      {w_data, w_last}
  ))
  else $error("write data changed before it was taken");

  a_dtcm_held :
  assert property (@(posedge clk) disable iff (rst) dtcm_req && !dtcm_gnt |=> dtcm_req && $stable(
      {dtcm_bank_sel, dtcm_row, dtcm_rd, dtcm_wdata}
  ))
  else $error("DTCM request changed before it was granted");

  a_dtcm_one_bank :
  assert property (@(posedge clk) disable iff (rst) dtcm_req |-> $onehot(dtcm_bank_sel))
  else $error("DMA DTCM request for more than one bank");

  // --------------------------------------------------------------------------
  // Pending covers every checked access not yet performed
  // --------------------------------------------------------------------------
  a_pending_tcm :
  assert property (@(posedge clk) disable iff (rst) dtcm_req |-> pending)
  else $error("DTCM request waiting without pending");

  a_pending_read :
  assert property (@(posedge clk) disable iff (rst) ar_valid |-> pending)
  else $error("read burst waiting without pending");

  a_pending_write :
  assert property (@(posedge clk) disable iff (rst) aw_valid |-> pending)
  else $error("write burst waiting without pending");

  // A burst that the bus has taken is performed only at its last read beat
  // or its write response, so it keeps pending high until then
  a_pending_outstanding :
  assert property (@(posedge clk) disable iff (rst)
      reads_total != '0 || writes_total != '0 |-> pending)
  else $error("%0d reads and %0d writes on the bus without pending", reads_total, writes_total);

  // The MPU answers in the next cycle, and pending keeps an MPU write from
  // changing the regions before that answer is used
  a_pending_lookup :
  assert property (@(posedge clk) disable iff (rst) lookup_valid |-> pending)
  else $error("MPU lookup asked without pending");

  // --------------------------------------------------------------------------
  // Reset and events
  // --------------------------------------------------------------------------
  // From the second cycle of reset, when every register has been cleared
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |=> !rst || (!ar_valid && !aw_valid && !w_valid && !dtcm_req))
  else $error("transfer offered during reset");

  // Four-state simulators only, started from unknown values
  a_known_out_of_reset :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {ar_valid, aw_valid, w_valid, dtcm_req, pending, done, err}
  ))
  else $error("unknown control output after reset");

  a_done_or_err :
  assert property (@(posedge clk) disable iff (rst) (done & err) == '0)
  else $error("channel reports done and error together");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_reads_full :
  cover property (@(posedge clk) disable iff (rst) reads_total == COUNT_W'(MAX_OUT));

  c_writes_full :
  cover property (@(posedge clk) disable iff (rst) writes_total == COUNT_W'(MAX_OUT));

  c_dtcm_refused :
  cover property (@(posedge clk) disable iff (rst) dtcm_req && !dtcm_gnt);

endmodule

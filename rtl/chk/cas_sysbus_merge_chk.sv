// ============================================================================
// cas_sysbus_merge_chk.sv : system-bus merge assertions
// ============================================================================
module cas_sysbus_merge_chk
  import cas_pkg::*;
(
    input logic                clk,
    input logic                rst_in,
    input logic                sys_ar_valid,
    input logic                sys_ar_ready,
    input logic [  ADDR_W-1:0] sys_ar_addr,
    input logic [SYS_ID_W-1:0] sys_ar_id,
    input logic [         2:0] sys_ar_prot,
    input logic                sys_r_valid,
    input logic [SYS_ID_W-1:0] sys_r_id,
    input logic                sys_r_last,
    input logic                sys_aw_valid,
    input logic [SYS_ID_W-1:0] sys_aw_id,
    input logic                dma_ar_valid,
    input logic                dma_r_valid,
    input logic                refill_ar_valid,
    input logic                refill_r_valid
);

  logic rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (),
      .rst   (rst)
  );

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  a_request_stable :
  assert property (@(posedge clk) disable iff (rst)
    sys_ar_valid && !sys_ar_ready |=> sys_ar_valid && $stable(
      sys_ar_addr
  ) && $stable(
      sys_ar_id
  ))
  else $error("read request changed before it was taken");

  // A refill waits only for a DMA request that is already shown
  a_refill_first :
  assert property (@(posedge clk) disable iff (rst)
    refill_ar_valid && !(sys_ar_valid && sys_ar_id == SYS_ID_REFILL) |-> $past(
      sys_ar_valid && !sys_ar_ready && sys_ar_id != SYS_ID_REFILL
  ))
  else $error("refill held behind a DMA request not yet shown");

  a_refill_prot :
  assert property (@(posedge clk) disable iff (rst)
    sys_ar_valid |-> ((sys_ar_id == SYS_ID_REFILL) ? sys_ar_prot[2:1] == 2'b10 :
                                                      sys_ar_prot == PROT_DMA))
  else $error("read protection does not match its ID");

  a_write_ids :
  assert property (@(posedge clk) disable iff (rst) sys_aw_valid |-> sys_aw_id < SYS_ID_REFILL)
  else $error("write with ID %0d", sys_aw_id);

  // --------------------------------------------------------------------------
  // Read data, by ID and in order for the cache
  // --------------------------------------------------------------------------
  logic [2:0] refill_reads_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      refill_reads_q <= '0;
    end else begin
      refill_reads_q <= refill_reads_q +
          3'(sys_ar_valid && sys_ar_ready && sys_ar_id == SYS_ID_REFILL) -
          3'(sys_r_valid && sys_r_last && sys_r_id == SYS_ID_REFILL);
    end
  end

  a_refill_data_expected :
  assert property (@(posedge clk) disable iff (rst)
    sys_r_valid && sys_r_id == SYS_ID_REFILL |-> refill_reads_q != '0)
  else $error("refill data with no refill outstanding");

  a_route :
  assert property (@(posedge clk) disable iff (rst)
    (refill_r_valid == (sys_r_valid && sys_r_id == SYS_ID_REFILL)) &&
    (dma_r_valid == (sys_r_valid && sys_r_id != SYS_ID_REFILL)))
  else $error("read data routed to the wrong port");

  logic unused_dma;
  assign unused_dma = dma_ar_valid;

endmodule

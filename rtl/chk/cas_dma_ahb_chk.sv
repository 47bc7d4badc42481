// ============================================================================
// cas_dma_ahb_chk.sv : AHB5 master protocol assertions of the DMA
// ============================================================================
module cas_dma_ahb_chk
  import cas_pkg::*;
(
    input logic              clk,
    input logic              rst_in,
    input logic [ADDR_W-1:0] haddr,
    input logic [       1:0] htrans,
    input logic              hwrite,
    input logic              hready,
    input logic              hresp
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

  localparam logic [1:0] TRANS_IDLE = 2'b00;
  localparam logic [1:0] TRANS_NONSEQ = 2'b10;
  localparam logic [1:0] TRANS_SEQ = 2'b11;

  // --------------------------------------------------------------------------
  // Data phase and failed burst, from the pins
  // --------------------------------------------------------------------------
  logic data_active_q;
  logic failed_q;
  logic error_first;

  assign error_first = data_active_q && !hready && hresp;

  always_ff @(posedge clk) begin
    if (rst) begin
      data_active_q <= 1'b0;
      failed_q      <= 1'b0;
    end else begin
      if (hready) begin
        data_active_q <= htrans[1];
      end
      if (error_first) begin
        failed_q <= 1'b1;
      end else if (htrans == TRANS_NONSEQ) begin
        failed_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Error response
  // --------------------------------------------------------------------------
  a_error_two_cycles :
  assert property (@(posedge clk) disable iff (rst)
      data_active_q && hready && hresp |-> $past(!hready && hresp))
  else $error("ERROR response of one cycle from the system slave");

  a_error_cancels :
  assert property (@(posedge clk) disable iff (rst) error_first |=> htrans == TRANS_IDLE)
  else $error("transfer not cancelled in the second cycle of an ERROR response");

  a_no_beat_after_error :
  assert property (@(posedge clk) disable iff (rst) failed_q |-> htrans != TRANS_SEQ)
  else $error("SEQ transfer at %h of a burst that got an ERROR response", haddr);

  // --------------------------------------------------------------------------
  // Transfers held in wait states
  // --------------------------------------------------------------------------
  a_address_held :
  assert property (@(posedge clk) disable iff (rst)
      htrans[1] && !hready && !hresp |=> $stable({haddr, htrans, hwrite}))
  else $error("transfer changed during a wait state");

  c_error_mid_burst :
  cover property (@(posedge clk) disable iff (rst) error_first && htrans == TRANS_SEQ);

endmodule

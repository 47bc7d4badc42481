// ============================================================================
// cas_dtcm_ecc_chk.sv : DTCM error log assertions
// ============================================================================
module cas_dtcm_ecc_chk
  import cas_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M
) (
    input logic                   clk,
    input logic                   rst_in,
    input logic                   corrected_q,
    input logic                   uncorrectable_q,
    input logic                   clear_corrected,
    input logic                   clear_uncorrectable,
    input logic                   any_corrected,
    input logic                   any_uncorrectable,
    input logic                   log_kind_q,
    input logic [      ROW_W+3:0] log_where,
    input logic [ECC_CHECK_W-1:0] log_syndrome_q,
    input logic [            1:0] log_req_q,
    input logic                   arm_q,
    input logic                   inject_used
);

  logic rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (),
      .rst   (rst)
  );

  logic [ROW_W+ECC_CHECK_W+6:0] log_fields;

  assign log_fields = {log_where, log_syndrome_q, log_req_q, log_kind_q};

  // The first uncorrectable error since the clear stays in the log
  a_log_keeps_uncorrectable :
  assert property (@(posedge clk) disable iff (rst)
      uncorrectable_q && !clear_uncorrectable |=> $stable(
      log_fields
  ) && log_kind_q)
  else $error("logged uncorrectable error replaced before its clear");

  // A corrected error stays in the log until an uncorrectable one or a clear
  a_log_keeps_corrected :
  assert property (@(posedge clk) disable iff (rst)
      corrected_q && !clear_corrected && !uncorrectable_q && !any_uncorrectable |=>
      $stable(
      log_fields
  ))
  else $error("logged corrected error replaced by another corrected one");

  a_uncorrectable_wins :
  assert property (@(posedge clk) disable iff (rst)
      any_uncorrectable && !(uncorrectable_q && !clear_uncorrectable) |=> log_kind_q)
  else $error("uncorrectable error not logged over a corrected one");

  a_sticky_set :
  assert property (@(posedge clk) disable iff (rst)
      any_corrected || any_uncorrectable |=>
      (corrected_q || !$past(
      any_corrected
  )) && (uncorrectable_q || !$past(
      any_uncorrectable
  )))
  else $error("error status bit not set by an event");

  a_inject_once :
  assert property (@(posedge clk) disable iff (rst) inject_used |-> arm_q)
  else $error("injection used while not armed");

endmodule

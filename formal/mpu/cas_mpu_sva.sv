// ============================================================================
// cas_mpu_sva.sv : simulation copy of the MPU register properties
// ============================================================================
module cas_mpu_sva
  import cas_pkg::*;
#(
    parameter int SETTINGS_W = 1
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  core_rst,
    input logic [SETTINGS_W-1:0] settings,
    input logic                  rb_req,
    input logic                  rb_we,
    input logic                  rb_host,
    input logic                  ls_pending,
    input logic                  host_pending,
    input logic                  dma_pending,
    input logic                  lock,
    input logic                  fault,
    input logic                  dma_check,
    input logic                  dma_allow
);

  logic pending;
  logic host_write;

  assign pending    = ls_pending || host_pending || dma_pending;
  assign host_write = rb_req && rb_we && rb_host;

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_no_write_while_pending :
  assert property (@(posedge clk) disable iff (rst) pending |=> $stable(settings))
  else $error("MPU settings changed while a checked access was pending");

  a_locked_host_write :
  assert property (@(posedge clk) disable iff (rst) lock && host_write |=> $stable(settings))
  else $error("host write changed a locked MPU register");

  a_lock_held :
  assert property (@(posedge clk) disable iff (rst) lock |=> lock)
  else $error("MPU lock cleared without a block reset");

  a_fault_held :
  assert property (@(posedge clk) disable iff (rst || core_rst) fault |=> fault)
  else $error("fault state left without a reset");

  a_dma_answer :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> dma_allow == $past(dma_check))
  else $error("DMA answer is not the lookup of the cycle before");

  // ==========================================================================
  // Exercise counts
  // ==========================================================================
  int unsigned count_pending;
  int unsigned count_changed;
  int unsigned count_locked_host;
  int unsigned count_fault;
  int unsigned count_dma_denied;

  always_ff @(posedge clk) begin
    if (!rst) begin
      if (pending) count_pending <= count_pending + 1;
      if (settings != $past(settings)) count_changed <= count_changed + 1;
      if (lock && host_write) count_locked_host <= count_locked_host + 1;
      if (fault) count_fault <= count_fault + 1;
      if (!dma_check) count_dma_denied <= count_dma_denied + 1;
    end
  end

  final begin
    $display("SVA-HITS cas_mpu pending %0d", count_pending);
    $display("SVA-HITS cas_mpu settings_changed %0d", count_changed);
    $display("SVA-HITS cas_mpu locked_host_write %0d", count_locked_host);
    $display("SVA-HITS cas_mpu fault_state %0d", count_fault);
    $display("SVA-HITS cas_mpu dma_denied %0d", count_dma_denied);
  end

endmodule

// ============================================================================
// cas_mpu_chk.sv : MPU and trap register assertions
// ============================================================================
module cas_mpu_chk
  import cas_pkg::*;
(
    input logic                   clk,
    input logic                   rst_in,
    input logic                   core_rst_in,
    input logic                   rb_req,
    input logic                   rb_we,
    input logic                   rb_host,
    input logic                   rb_err,
    input logic                   on_mpu,
    input logic                   mpu_write,
    input logic                   mpu_changed,
    input logic                   lock,
    input logic                   ls_pending,
    input logic                   host_pending,
    input logic                   dma_pending,
    input logic                   stopped,
    input logic [4:0][ADDR_W-1:0] first,
    input logic [4:0][ADDR_W-1:0] last,
    input logic [4:0]             valid,
    input logic [4:0]             window
);

  // --------------------------------------------------------------------------
  // Reset gate
  // --------------------------------------------------------------------------
  logic rst;
  logic core_rst;

  cas_chk_reset_gate u_reset_gate (
      .clk   (clk),
      .rst_in(rst_in),
      .seen  (),
      .rst   (rst)
  );

  cas_chk_reset_gate u_core_reset_gate (
      .clk   (clk),
      .rst_in(core_rst_in),
      .seen  (),
      .rst   (core_rst)
  );

  localparam logic [ADDR_W-1:0] GRANULE = 32'd64;

  a_write_after_drain :
  assert property (@(posedge clk) disable iff (rst)
      mpu_write |-> !ls_pending && !host_pending && !dma_pending)
  else $error("MPU register write took effect with checked accesses pending");

  a_changed_pulse :
  assert property (@(posedge clk) disable iff (rst) mpu_write |=> mpu_changed)
  else $error("MPU write without mpu_changed");

  a_locked_host_write :
  assert property (@(posedge clk) disable iff (rst)
      rb_req && rb_we && rb_host && on_mpu && lock |-> rb_err)
  else $error("host write to a locked MPU register accepted");

  a_stopped_until_reset :
  assert property (@(posedge clk) disable iff (rst || core_rst) stopped |=> stopped)
  else $error("fault state left without a reset");

  // The two-granule rule of the lookup holds only for ranges under 64 bytes.
  // A QPP window asks for one region that holds both ends instead.
  for (genvar port = 0; port < 5; port++) begin : g_port
    a_short_range :
    assert property (@(posedge clk) disable iff (rst)
        valid[port] && !window[port] |-> last[port] - first[port] < GRANULE)
    else
      $error(
          "lookup port %0d range %h..%h spans more than one granule step",
          port,
          first[port],
          last[port]
      );
  end

endmodule

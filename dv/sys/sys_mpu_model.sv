// ============================================================================
// sys_mpu_model.sv : MPU lookup stand-in with one deny window
// ============================================================================
module sys_mpu_model (
    input  logic                 clk,
           cas_mpu_if.mpu        port,
    input  logic          [31:0] deny_first [2],
    input  logic          [31:0] deny_last  [2],
    input  logic                 deny_enable,
    output int                   priv_errors
);
  assign port.allow = !(deny_enable && port.valid &&
                        ((port.addr_first <= deny_last[0] && port.addr_last >= deny_first[0]) ||
                         (port.addr_first <= deny_last[1] && port.addr_last >= deny_first[1])));

  initial priv_errors = 0;

  // Host lookups must use user permissions
  always @(posedge clk) begin
    if (port.valid && (port.priv || port.addr_first > port.addr_last)) begin
      priv_errors <= priv_errors + 1;
    end
  end
endmodule

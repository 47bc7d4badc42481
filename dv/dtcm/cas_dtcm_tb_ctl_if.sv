// ============================================================================
// cas_dtcm_tb_ctl_if.sv : DTCM testbench clock, reset and status
// ============================================================================
interface cas_dtcm_tb_ctl_if;
  import cas_pkg::*;

  logic                        clk;
  logic                        rst;
  arb_cfg_t                    cfg;
  logic     [NUM_REQ-1:0]      urgent;
  logic     [NUM_REQ-1:0][7:0] wait_cycles;
endinterface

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

  // Error register access, one cycle a request
  logic                        rb_req;
  logic                        rb_we;
  logic     [          11:0]   rb_offset;
  logic     [          31:0]   rb_wdata;
  logic                        rb_host;
  logic                        rb_err;
  logic     [          31:0]   rb_rdata;
  logic                        lock;
  logic                        ecc_corrected;
  logic                        ecc_uncorrectable;
endinterface

// ============================================================================
// dma_tb_if.sv : DMA bench clock, reset and system bus pins
// ============================================================================
interface dma_tb_if;

  logic          clk;
  logic          rst;
  longint        cycle;

  // AXI4 master pins
  logic   [ 2:0] awid;
  logic   [31:0] awaddr;
  logic   [ 7:0] awlen;
  logic   [ 2:0] awsize;
  logic   [ 1:0] awburst;
  logic   [ 2:0] awprot;
  logic          awvalid;
  logic          awready;
  logic   [63:0] wdata;
  logic   [ 7:0] wstrb;
  logic          wlast;
  logic          wvalid;
  logic          wready;
  logic   [ 2:0] bid;
  logic   [ 1:0] bresp;
  logic          bvalid;
  logic          bready;
  logic   [ 2:0] arid;
  logic   [31:0] araddr;
  logic   [ 7:0] arlen;
  logic   [ 2:0] arsize;
  logic   [ 1:0] arburst;
  logic   [ 2:0] arprot;
  logic          arvalid;
  logic          arready;
  logic   [ 2:0] rid;
  logic   [63:0] rdata;
  logic   [ 1:0] rresp;
  logic          rlast;
  logic          rvalid;
  logic          rready;

  // AHB5 master pins
  logic   [31:0] haddr;
  logic   [ 1:0] htrans;
  logic          hwrite;
  logic   [ 2:0] hsize;
  logic   [ 2:0] hburst;
  logic   [ 3:0] hprot;
  logic   [31:0] hwdata;
  logic   [31:0] hrdata;
  logic          hready;
  logic          hresp;

  // Engine outputs
  logic          pending;
  logic   [ 3:0] done;
  logic   [ 3:0] err;
  logic          mpu_lock;

endinterface

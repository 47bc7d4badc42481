// ============================================================================
// cas_tb_dma_if.sv : DMA master signals between top and memory model
// ============================================================================
`timescale 1ns / 1ps

interface cas_tb_dma_if (
    input logic clk
);
  // AXI4 master of build M
  logic [ 2:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic [ 2:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [ 2:0] arid;
  logic [31:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic [ 2:0] arprot;
  logic        arvalid;
  logic        arready;
  logic [ 2:0] rid;
  logic [63:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready;

  // AHB5 master of build N
  logic [31:0] haddr;
  logic [ 1:0] htrans;
  logic        hwrite;
  logic [ 2:0] hsize;
  logic [ 2:0] hburst;
  logic [ 3:0] hprot;
  logic [31:0] hwdata;
  logic [31:0] hrdata;
  logic        hready;
  logic        hresp;

  // Slave side at rest
  function automatic void idle();
    awready = 1'b0;
    wready  = 1'b0;
    bid     = '0;
    bresp   = '0;
    bvalid  = 1'b0;
    arready = 1'b0;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
    rvalid  = 1'b0;
    hrdata  = '0;
    hready  = 1'b1;
    hresp   = 1'b0;
  endfunction
endinterface

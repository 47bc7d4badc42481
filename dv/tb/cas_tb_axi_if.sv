// ============================================================================
// cas_tb_axi_if.sv : host AXI4 signals between bench and top
// ============================================================================
`timescale 1ns / 1ps

interface cas_tb_axi_if (
    input logic clk
);
  logic [ 3:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [ 3:0] arid;
  logic [31:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        arvalid;
  logic        arready;
  logic [ 3:0] rid;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready;

  // Master side at rest
  function automatic void idle();
    awid    = '0;
    awaddr  = '0;
    awlen   = '0;
    awsize  = 3'd2;
    awburst = 2'd1;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wlast   = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arid    = '0;
    araddr  = '0;
    arlen   = '0;
    arsize  = 3'd2;
    arburst = 2'd1;
    arvalid = 1'b0;
    rready  = 1'b0;
  endfunction
endinterface

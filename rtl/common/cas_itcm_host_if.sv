// ============================================================================
// cas_itcm_host_if.sv : host access port of the instruction TCM
// ============================================================================
interface cas_itcm_host_if;
  import cas_pkg::*;

  logic                     req;
  logic                     we;
  logic [ITCM_ADDR_W-1:0]   addr;
  logic [31:0]              wdata;
  logic [3:0]               wstrb;

  logic                     gnt;
  logic                     rvalid;
  logic [31:0]              rdata;

  modport host(
      output req,
      output we,
      output addr,
      output wdata,
      output wstrb,
      input  gnt,
      input  rvalid,
      input  rdata
  );

  modport fetch(
      input  req,
      input  we,
      input  addr,
      input  wdata,
      input  wstrb,
      output gnt,
      output rvalid,
      output rdata
  );
endinterface

// ============================================================================
// cas_dtcm_if.sv : DTCM requester port
// ============================================================================
interface cas_dtcm_if #(
    parameter int ROW_W = cas_pkg::DTCM_ROW_W_M
);
  import cas_pkg::*;

  // Request, held stable until granted
  logic                              req;
  logic [DTCM_BANKS-1:0]             bank_sel;
  logic [DTCM_BANKS-1:0][ROW_W-1:0]  row;
  logic [DTCM_BANKS-1:0][DTCM_HALVES-1:0] rd;
  logic [DTCM_BANKS-1:0][7:0]        be;
  logic [DTCM_BANKS-1:0][63:0]       wdata;

  // Grant in the request cycle, read data and error one cycle after the grant
  logic                              gnt;
  logic                              rvalid;
  logic [DTCM_BANKS-1:0][63:0]       rdata;
  logic [DTCM_BANKS-1:0][DTCM_HALVES-1:0] rerr;

  modport requester(
      output req,
      output bank_sel,
      output row,
      output rd,
      output be,
      output wdata,
      input  gnt,
      input  rvalid,
      input  rdata,
      input  rerr
  );

  modport arbiter(
      input  req,
      input  bank_sel,
      input  row,
      input  rd,
      input  be,
      input  wdata,
      output gnt,
      output rvalid,
      output rdata,
      output rerr
  );

  modport monitor(
      input req,
      input bank_sel,
      input row,
      input rd,
      input be,
      input wdata,
      input gnt,
      input rvalid,
      input rdata,
      input rerr
  );
endinterface

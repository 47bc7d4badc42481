// ============================================================================
// cas_regbus_if.sv : control register bus, one instance per slave
// ============================================================================
interface cas_regbus_if;
  import cas_pkg::*;

  // Master side, after the core/host arbiter
  logic                  req;
  logic                  we;
  logic [RB_ADDR_W-1:0]  addr;
  logic [31:0]           wdata;
  logic                  priv;
  logic                  host;
  logic                  commit;

  // Arbiter to every slave, an MPU page write was on the bus last cycle
  logic                  drain;

  // Slave side, combinational in the request cycle
  logic                  ready;
  logic                  err;
  logic [31:0]           rdata;

  // Arbiter to the core, a registered promise of this cycle to a write
  logic                  promise;

  modport master(
      output req,
      output we,
      output addr,
      output wdata,
      output priv,
      output host,
      output commit,
      output drain,
      input  ready,
      input  err,
      input  rdata,
      input  promise
  );

  modport slave(
      input  req,
      input  we,
      input  addr,
      input  wdata,
      input  priv,
      input  host,
      input  commit,
      input  drain,
      output ready,
      output err,
      output rdata,
      output promise
  );
endinterface

// ============================================================================
// cas_sysbus_if.sv : system-bus burst port of the DMA and the cache
// ============================================================================
interface cas_sysbus_if;
  import cas_pkg::*;

  localparam int ID_W = SYS_ID_W;
  localparam int LEN_W = 3;
  localparam int DATA_W = 64;

  // Read request
  logic              ar_valid;
  logic              ar_ready;
  logic [ADDR_W-1:0] ar_addr;
  logic [  ID_W-1:0] ar_id;
  logic [ LEN_W-1:0] ar_len;
  logic [       2:0] ar_prot;

  // Read data, never stalled
  logic              r_valid;
  logic [  ID_W-1:0] r_id;
  logic [DATA_W-1:0] r_data;
  logic              r_last;
  logic              r_err;

  // Write request
  logic              aw_valid;
  logic              aw_ready;
  logic [ADDR_W-1:0] aw_addr;
  logic [  ID_W-1:0] aw_id;
  logic [ LEN_W-1:0] aw_len;
  logic [       2:0] aw_prot;

  // Write data, in the order of the write requests
  logic              w_valid;
  logic              w_ready;
  logic [DATA_W-1:0] w_data;
  logic              w_last;

  // Write response, never stalled
  logic              b_valid;
  logic [  ID_W-1:0] b_id;
  logic              b_err;

  // A request taken by the bridge and not yet wholly on the bus
  logic              held;

  modport master(
      output ar_valid,
      input ar_ready,
      output ar_addr,
      output ar_id,
      output ar_len,
      output ar_prot,
      input r_valid,
      input r_id,
      input r_data,
      input r_last,
      input r_err,
      output aw_valid,
      input aw_ready,
      output aw_addr,
      output aw_id,
      output aw_len,
      output aw_prot,
      output w_valid,
      input w_ready,
      output w_data,
      output w_last,
      input b_valid,
      input b_id,
      input b_err,
      input held
  );

  modport slave(
      input ar_valid,
      output ar_ready,
      input ar_addr,
      input ar_id,
      input ar_len,
      input ar_prot,
      output r_valid,
      output r_id,
      output r_data,
      output r_last,
      output r_err,
      input aw_valid,
      output aw_ready,
      input aw_addr,
      input aw_id,
      input aw_len,
      input aw_prot,
      input w_valid,
      output w_ready,
      input w_data,
      input w_last,
      output b_valid,
      output b_id,
      output b_err,
      output held
  );

  modport monitor(
      input ar_valid,
      input ar_ready,
      input ar_addr,
      input ar_id,
      input ar_len,
      input ar_prot,
      input r_valid,
      input r_id,
      input r_data,
      input r_last,
      input r_err,
      input aw_valid,
      input aw_ready,
      input aw_addr,
      input aw_id,
      input aw_len,
      input aw_prot,
      input w_valid,
      input w_ready,
      input w_data,
      input w_last,
      input b_valid,
      input b_id,
      input b_err,
      input held
  );
endinterface

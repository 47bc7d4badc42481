// ============================================================================
// cas_refill_if.sv : instruction cache refill port to the system bus
// ============================================================================
interface cas_refill_if;
  import cas_pkg::*;

  localparam int DATA_W = 64;

  // Line read request, one burst of four 64-bit beats
  logic              ar_valid;
  logic              ar_ready;
  logic [ADDR_W-1:0] ar_addr;
  logic              ar_priv;

  // Read data, in request order and never stalled
  logic              r_valid;
  logic [DATA_W-1:0] r_data;
  logic              r_last;
  logic              r_err;

  // A refill checked by its execute lookup and not yet at its last beat
  logic              pending;

  modport cache(
      output ar_valid,
      input ar_ready,
      output ar_addr,
      output ar_priv,
      input r_valid,
      input r_data,
      input r_last,
      input r_err,
      output pending
  );

  modport merge(
      input ar_valid,
      output ar_ready,
      input ar_addr,
      input ar_priv,
      output r_valid,
      output r_data,
      output r_last,
      output r_err
  );

  modport monitor(
      input ar_valid,
      input ar_ready,
      input ar_addr,
      input ar_priv,
      input r_valid,
      input r_data,
      input r_last,
      input r_err,
      input pending
  );
endinterface

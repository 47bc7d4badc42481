// ============================================================================
// cas_mpu_if.sv : MPU lookup port
// ============================================================================
interface cas_mpu_if;
  import cas_pkg::*;

  logic                     valid;
  logic [ADDR_W-1:0]        addr_first;
  logic [ADDR_W-1:0]        addr_last;
  logic                     window;
  mpu_access_e              access;
  logic                     priv;
  logic [DOMAIN_W-1:0]      domain;

  logic                     allow;

  modport requester(
      output valid,
      output addr_first,
      output addr_last,
      output window,
      output access,
      output priv,
      output domain,
      input  allow
  );

  modport mpu(
      input  valid,
      input  addr_first,
      input  addr_last,
      input  window,
      input  access,
      input  priv,
      input  domain,
      output allow
  );
endinterface

// ============================================================================
// dma_mpu_model.sv : MPU lookup stand-in with deny windows
// ============================================================================
module dma_mpu_model #(
    parameter int WINDOWS = 4
) (
    input logic                 clk,
    input logic                 rst,
          cas_mpu_if.mpu        port,
    input logic                 pending,
    input logic                 dtcm_req,
    input logic                 dtcm_gnt,
    input logic          [31:0] dtcm_addr,
    input logic                 dtcm_write,
    input logic                 ar_taken,
    input logic          [31:0] ar_addr,
    input logic                 aw_taken,
    input logic          [31:0] aw_addr
);
  import cas_pkg::*;

  // Windows in force, and the set the bench asks for
  typedef struct {
    bit          enable;
    logic [31:0] first;
    logic [31:0] last;
    logic [2:0]  domain;
    bit          deny_read;
    bit          deny_write;
  } window_t;

  window_t active       [WINDOWS];
  window_t staged       [WINDOWS];
  bit      change_req;
  longint  cycle;
  longint  effect_cycle;
  int      violations;
  int      lookups;

  function automatic bit denied(logic [31:0] first, logic [31:0] last, logic [2:0] domain,
                                bit write, bit any_domain);
    for (int w = 0; w < WINDOWS; w++) begin
      if (active[w].enable && (any_domain || active[w].domain == domain) &&
          first <= active[w].last && last >= active[w].first &&
          (write ? active[w].deny_write : active[w].deny_read)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The answer comes in the cycle after the lookup, from the windows in force
  // when it was asked
  logic allow_q;

  always @(posedge clk) begin
    if (rst) begin
      allow_q <= 1'b1;
    end else begin
      allow_q <=
          !denied(port.addr_first, port.addr_last, port.domain, port.access == MPU_WRITE, 1'b0);
    end
  end

  assign port.allow = allow_q;

  initial begin
    for (int w = 0; w < WINDOWS; w++) begin
      active[w].enable = 1'b0;
      staged[w].enable = 1'b0;
    end
    change_req   = 1'b0;
    cycle        = 0;
    effect_cycle = -1;
    violations   = 0;
    lookups      = 0;
  end

  // A change takes effect at an edge where nothing checked is pending, as a
  // register write to the MPU does
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (port.valid) begin
      lookups <= lookups + 1;
      if (port.priv) begin
        violations <= violations + 1;
        $error("DMA lookup with supervisor permissions");
      end
      if (!rst && !pending) begin
        violations <= violations + 1;
        $error("DMA lookup asked without pending, so a change could overtake its answer");
      end
    end
    if (change_req && !pending) begin
      active       <= staged;
      change_req   <= 1'b0;
      effect_cycle <= cycle;
    end
  end

  // Containment: nothing is performed inside a window in force
  always @(posedge clk) begin
    if (!rst) begin
      if (dtcm_req && dtcm_gnt && denied(dtcm_addr, dtcm_addr + 7, 3'd0, dtcm_write, 1'b1)) begin
        violations <= violations + 1;
        $error("DTCM access at %h performed inside a denied window", dtcm_addr);
      end
      if (ar_taken && denied(ar_addr, ar_addr, 3'd0, 1'b0, 1'b1)) begin
        violations <= violations + 1;
        $error("read burst at %h issued inside a denied window", ar_addr);
      end
      if (aw_taken && denied(aw_addr, aw_addr, 3'd0, 1'b1, 1'b1)) begin
        violations <= violations + 1;
        $error("write burst at %h issued inside a denied window", aw_addr);
      end
    end
  end

endmodule

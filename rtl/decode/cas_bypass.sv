// ============================================================================
// cas_bypass.sv : EX1 operand bypass
// ============================================================================
module cas_bypass
  import cas_pkg::*;
  import cas_decode_pkg::*;
(
    // Only the read addresses of the bundle record are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  bundle_t                                          ex1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [   SLOTS-1:0][SR_PORTS-1:0][ XLEN-1:0] s_held,
    input  logic     [   SLOTS-1:0][VR_PORTS-1:0][ VLEN-1:0] v_held,
    input  logic     [   SLOTS-1:0][PR_PORTS-1:0][LANES-1:0] p_held,
    input  sw_port_t [         2:0]                          s_ex2,
    input  pw_port_t                                         p_ex2,
    input  sw_port_t [SW_PORTS-1:0]                          s_last,
    input  vw_port_t [VW_PORTS-1:0]                          v_last,
    input  pw_port_t [PW_PORTS-1:0]                          p_last,
    output logic     [   SLOTS-1:0][SR_PORTS-1:0][ XLEN-1:0] s_opnd,
    output logic     [   SLOTS-1:0][VR_PORTS-1:0][ VLEN-1:0] v_opnd,
    output logic     [   SLOTS-1:0][PR_PORTS-1:0][LANES-1:0] p_opnd
);

  // --------------------------------------------------------------------------
  // Scalar, youngest first: EX2, then last writes, then the held value
  // --------------------------------------------------------------------------
  always_comb begin
    logic            hit_ex2;
    logic            hit_last;
    logic [XLEN-1:0] from_ex2;
    logic [XLEN-1:0] from_last;
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < SR_PORTS; p++) begin
        hit_ex2   = 1'b0;
        hit_last  = 1'b0;
        from_ex2  = '0;
        from_last = '0;
        for (int e = 0; e < 3; e++) begin
          if (s_ex2[e].we && s_ex2[e].addr == ex1.slot[s].sr_addr[p]) begin
            hit_ex2 = 1'b1;
            from_ex2 |= s_ex2[e].data;
          end
        end
        for (int e = 0; e < SW_PORTS; e++) begin
          if (s_last[e].we && s_last[e].addr == ex1.slot[s].sr_addr[p]) begin
            hit_last = 1'b1;
            from_last |= s_last[e].data;
          end
        end
        s_opnd[s][p] = hit_ex2 ? from_ex2 : (hit_last ? from_last : s_held[s][p]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Vector, last writes only
  // --------------------------------------------------------------------------
  always_comb begin
    logic            hit_last;
    logic [VLEN-1:0] from_last;
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < VR_PORTS; p++) begin
        hit_last  = 1'b0;
        from_last = '0;
        for (int e = 0; e < VW_PORTS; e++) begin
          if (v_last[e].we && v_last[e].addr == ex1.slot[s].vr_addr[p]) begin
            hit_last = 1'b1;
            from_last |= v_last[e].data;
          end
        end
        v_opnd[s][p] = hit_last ? from_last : v_held[s][p];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Predicates, p0 never written
  // --------------------------------------------------------------------------
  always_comb begin
    logic             hit_last;
    logic [LANES-1:0] from_last;
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < PR_PORTS; p++) begin
        hit_last  = 1'b0;
        from_last = '0;
        for (int e = 0; e < PW_PORTS; e++) begin
          if (p_last[e].we && p_last[e].addr == ex1.slot[s].pr_addr[p]) begin
            hit_last = 1'b1;
            from_last |= p_last[e].data;
          end
        end
        if (p_ex2.we && p_ex2.addr == ex1.slot[s].pr_addr[p]) begin
          p_opnd[s][p] = p_ex2.data;
        end else if (hit_last) begin
          p_opnd[s][p] = from_last;
        end else begin
          p_opnd[s][p] = p_held[s][p];
        end
      end
    end
  end

endmodule

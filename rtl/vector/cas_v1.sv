// ============================================================================
// cas_v1.sv : V1 slot with ALU, permutes, soft bits and ACS
// ============================================================================
module cas_v1
  import cas_pkg::*;
  import cas_vector_pkg::*;
#(
    parameter bit BUILD_M = 1'b1
) (
    input  logic      clk,
    input  logic      en,
    input  v_issue_t  issue,
    output v_result_t result
);

  // --------------------------------------------------------------------------
  // Unit select
  // --------------------------------------------------------------------------
  logic     [OPC_W-1:0] opc;
  v1_unit_e             unit;
  v1_unit_e             unit_q;

  always_comb begin
    opc = opcode(issue.op);
    if (opc inside {[V1_ILV : V1_REV]}) unit = V1_UNIT_PERM;
    else if (opc inside {[V1_PACK8 : V1_UNPK4]}) unit = V1_UNIT_PACK;
    else if (BUILD_M && opc inside {V1_ACSF, V1_ACSB}) unit = V1_UNIT_ACS;
    else unit = V1_UNIT_ALU;
  end

  always_ff @(posedge clk) begin
    if (en) unit_q <= unit;
  end

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------
  v_result_t alu_result;
  v_result_t perm_result;
  v_result_t pack_result;
  v_result_t acs_result;

  cas_valu u_valu (
      .clk   (clk),
      .en    (en),
      .sel   (unit == V1_UNIT_ALU),
      .issue (issue),
      .result(alu_result)
  );

  cas_vperm u_vperm (
      .clk   (clk),
      .en    (en),
      .sel   (unit == V1_UNIT_PERM),
      .issue (issue),
      .result(perm_result)
  );

  cas_vpack u_vpack (
      .clk   (clk),
      .en    (en),
      .sel   (unit == V1_UNIT_PACK),
      .issue (issue),
      .result(pack_result)
  );

  if (BUILD_M) begin : g_turbo
    cas_turbo_acs u_turbo_acs (
        .clk   (clk),
        .en    (en),
        .sel   (unit == V1_UNIT_ACS),
        .issue (issue),
        .result(acs_result)
    );
  end else begin : g_no_turbo
    assign acs_result = '0;
  end

  // --------------------------------------------------------------------------
  // Result mux
  // --------------------------------------------------------------------------
  always_comb begin
    unique case (unit_q)
      V1_UNIT_PERM: result = perm_result;
      V1_UNIT_PACK: result = pack_result;
      V1_UNIT_ACS:  result = acs_result;
      default:      result = alu_result;
    endcase
  end

endmodule

// ============================================================================
// cas_v0.sv : V0 slot with ALU, MAC, turbo, Viterbi and FFT
// ============================================================================
module cas_v0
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
  v0_unit_e             unit;
  v0_unit_e             unit_q;

  always_comb begin
    opc = opcode(issue.op);
    if (opc inside {[V0_MUL : V0_CMULR]}) unit = V0_UNIT_MAC;
    else if (BUILD_M && opc == V0_EXT) unit = V0_UNIT_EXT;
    else if (opc == V0_VACS) unit = V0_UNIT_VACS;
    else if (opc == V0_FFT4) unit = V0_UNIT_FFT;
    else unit = V0_UNIT_ALU;
  end

  always_ff @(posedge clk) begin
    if (en) unit_q <= unit;
  end

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------
  v_result_t alu_result;
  v_result_t mac_result;
  v_result_t ext_result;
  v_result_t vacs_result;
  v_result_t fft_result;

  cas_valu u_valu (
      .clk   (clk),
      .en    (en),
      .sel   (unit == V0_UNIT_ALU),
      .issue (issue),
      .result(alu_result)
  );

  cas_vmac u_vmac (
      .clk   (clk),
      .en    (en),
      .sel   (unit == V0_UNIT_MAC),
      .issue (issue),
      .result(mac_result)
  );

  if (BUILD_M) begin : g_turbo
    cas_turbo_ext u_turbo_ext (
        .clk   (clk),
        .en    (en),
        .sel   (unit == V0_UNIT_EXT),
        .issue (issue),
        .result(ext_result)
    );
  end else begin : g_no_turbo
    assign ext_result = '0;
  end

  cas_vacs u_vacs (
      .clk   (clk),
      .en    (en),
      .sel   (unit == V0_UNIT_VACS),
      .issue (issue),
      .result(vacs_result)
  );

  cas_vfft u_vfft (
      .clk   (clk),
      .en    (en),
      .sel   (unit == V0_UNIT_FFT),
      .issue (issue),
      .result(fft_result)
  );

  // --------------------------------------------------------------------------
  // Result mux
  // --------------------------------------------------------------------------
  always_comb begin
    unique case (unit_q)
      V0_UNIT_MAC:  result = mac_result;
      V0_UNIT_EXT:  result = ext_result;
      V0_UNIT_VACS: result = vacs_result;
      V0_UNIT_FFT:  result = fft_result;
      default:      result = alu_result;
    endcase
  end

endmodule

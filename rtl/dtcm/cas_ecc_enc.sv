// ============================================================================
// cas_ecc_enc.sv : (39,32) Hsiao encoder of one bank half
// ============================================================================
module cas_ecc_enc
  import cas_pkg::*;
(
    input  logic [ECC_DATA_W-1:0] data,
    output logic [ECC_CODE_W-1:0] code
);

  logic [ECC_CHECK_W-1:0] check;

  always_comb begin
    for (int c = 0; c < ECC_CHECK_W; c++) begin
      check[c] = ^(data & ECC_ROWS[c]);
    end
  end

  assign code = {check, data};

endmodule

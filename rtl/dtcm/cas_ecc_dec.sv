// ============================================================================
// cas_ecc_dec.sv : (39,32) Hsiao decoder of one bank half
// ============================================================================
module cas_ecc_dec
  import cas_pkg::*;
(
    input  logic [ ECC_CODE_W-1:0] code,
    output logic [ ECC_DATA_W-1:0] data,
    output logic [ ECC_CODE_W-1:0] fixed,
    output logic [ECC_CHECK_W-1:0] syndrome,
    output logic                   corrected,
    output logic                   uncorrectable
);

  // --------------------------------------------------------------------------
  // Syndrome
  // --------------------------------------------------------------------------
  logic [ ECC_DATA_W-1:0] stored;
  logic [ECC_CHECK_W-1:0] stored_check;

  assign stored       = code[ECC_DATA_W-1:0];
  assign stored_check = code[ECC_CODE_W-1:ECC_DATA_W];

  always_comb begin
    for (int c = 0; c < ECC_CHECK_W; c++) begin
      syndrome[c] = stored_check[c] ^ (^(stored & ECC_ROWS[c]));
    end
  end

  // --------------------------------------------------------------------------
  // Correction
  // --------------------------------------------------------------------------
  // Every data column has weight 3 and every check column weight 1, so a
  // syndrome of any other weight, or of weight 3 outside the matrix, is an
  // uncorrectable error.
  logic [ECC_DATA_W-1:0] flip;
  logic                  data_hit;
  logic                  check_hit;

  always_comb begin
    for (int d = 0; d < ECC_DATA_W; d++) begin
      logic [ECC_CHECK_W-1:0] column;
      for (int c = 0; c < ECC_CHECK_W; c++) begin
        column[c] = ECC_ROWS[c][d];
      end
      flip[d] = (syndrome == column);
    end
  end

  assign data_hit      = |flip;
  assign check_hit     = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign data          = stored ^ flip;
  assign fixed         = {stored_check ^ (check_hit ? syndrome : '0), data};
  assign corrected     = data_hit || check_hit;
  assign uncorrectable = (syndrome != '0) && !corrected;

endmodule

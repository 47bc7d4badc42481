// ============================================================================
// cas_ecc_ref_pkg.sv : DTCM code from the interface specification table
// ============================================================================
package cas_ecc_ref_pkg;

  // Check bits of each data bit, data bit 0 first
  localparam logic [6:0] ECC_COLUMN[32] = '{
      7'h0B, 7'h13, 7'h23, 7'h43, 7'h0D, 7'h15, 7'h25, 7'h45,
      7'h19, 7'h29, 7'h31, 7'h51, 7'h61, 7'h0E, 7'h16, 7'h26,
      7'h46, 7'h1A, 7'h2A, 7'h4A, 7'h32, 7'h52, 7'h62, 7'h1C,
      7'h2C, 7'h4C, 7'h34, 7'h54, 7'h64, 7'h58, 7'h68, 7'h70
  };

  typedef enum int {
    HALF_CLEAN,
    HALF_CORRECTED,
    HALF_UNCORRECTABLE
  } half_status_e;

  function automatic logic [38:0] ecc_encode(logic [31:0] data);
    logic [6:0] check = '0;
    for (int d = 0; d < 32; d++) if (data[d]) check ^= ECC_COLUMN[d];
    return {check, data};
  endfunction

  function automatic half_status_e ecc_decode(logic [38:0] code, output logic [31:0] data,
                                              output logic [6:0] syndrome);
    logic [38:0] fresh = ecc_encode(code[31:0]);
    syndrome = fresh[38:32] ^ code[38:32];
    data     = code[31:0];
    if (syndrome == '0) return HALF_CLEAN;
    for (int d = 0; d < 32; d++) begin
      if (syndrome == ECC_COLUMN[d]) begin
        data[d] = !data[d];
        return HALF_CORRECTED;
      end
    end
    return ($countones(syndrome) == 1) ? HALF_CORRECTED : HALF_UNCORRECTABLE;
  endfunction

  // Syndrome of a flip pattern over the 39 bits
  function automatic logic [6:0] ecc_syndrome(logic [38:0] flips);
    logic [31:0] data;
    logic [6:0]  syndrome;
    void'(ecc_decode(ecc_encode(32'h0) ^ flips, data, syndrome));
    return syndrome;
  endfunction

endpackage

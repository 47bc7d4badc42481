// ============================================================================
// cas_ecc_prop.sv : proof harness of the DTCM error correcting code
// ============================================================================
// The code has no state, so every data word and every flip of weight 0, 1 or
// 2 is covered at depth 1.
module cas_ecc_prop
  import cas_pkg::*;
(
    input logic                  clk,
    input logic [ECC_DATA_W-1:0] data,
    input logic [           5:0] first,
    input logic [           5:0] second
);

  logic [ECC_CODE_W-1:0]                    code;
  logic [ECC_CODE_W-1:0]                    single;
  logic [ECC_CODE_W-1:0]                    double;
  logic [           2:0][ECC_DATA_W-1:0]    decoded;
  logic [           2:0][ECC_CODE_W-1:0]    fixed;
  logic [           2:0][ECC_CHECK_W-1:0]   syndrome;
  logic [           2:0]                    corrected;
  logic [           2:0]                    uncorrectable;
  logic                                     first_in;
  logic                                     pair_in;

  assign first_in = first < 6'(ECC_CODE_W);
  assign pair_in  = first_in && second < 6'(ECC_CODE_W) && second != first;
  assign single   = code ^ (ECC_CODE_W'(1) << first);
  assign double   = single ^ (ECC_CODE_W'(1) << second);

  cas_ecc_enc u_enc (
      .data(data),
      .code(code)
  );

  for (genvar n = 0; n < 3; n++) begin : g_dec
    cas_ecc_dec u_dec (
        .code         (n == 0 ? code : (n == 1 ? single : double)),
        .data         (decoded[n]),
        .fixed        (fixed[n]),
        .syndrome     (syndrome[n]),
        .corrected    (corrected[n]),
        .uncorrectable(uncorrectable[n])
    );
  end

  a_clean :
  assert property (@(posedge clk) decoded[0] == data && fixed[0] == code && !corrected[0] &&
                                  !uncorrectable[0]);

  a_single :
  assert property (@(posedge clk) !first_in || (decoded[1] == data && fixed[1] == code &&
                                                corrected[1] && !uncorrectable[1]));

  a_double :
  assert property (@(posedge clk) !pair_in || (uncorrectable[2] && !corrected[2]));

endmodule

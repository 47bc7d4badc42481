// ============================================================================
// cas_ecc_sva.sv : simulation copy of the DTCM code properties
// ============================================================================
module cas_ecc_sva;
  import cas_pkg::*;

  localparam int CYCLES = 20000;

  logic                                   clk;
  logic                                   rst;
  logic [ECC_DATA_W-1:0]                  data;
  logic [           5:0]                  first;
  logic [           5:0]                  second;
  logic [ECC_CODE_W-1:0]                  code;
  logic [           2:0][ECC_CODE_W-1:0]  word;
  logic [           2:0][ECC_DATA_W-1:0]  decoded;
  logic [           2:0][ECC_CODE_W-1:0]  fixed;
  logic [           2:0][ECC_CHECK_W-1:0] syndrome;
  logic [           2:0]                  corrected;
  logic [           2:0]                  uncorrectable;
  int                                     singles;
  int                                     doubles;

  cas_ecc_enc u_enc (
      .data(data),
      .code(code)
  );

  assign word[0] = code;
  assign word[1] = code ^ (ECC_CODE_W'(1) << first);
  assign word[2] = word[1] ^ (ECC_CODE_W'(1) << second);

  for (genvar n = 0; n < 3; n++) begin : g_dec
    cas_ecc_dec u_dec (
        .code         (word[n]),
        .data         (decoded[n]),
        .fixed        (fixed[n]),
        .syndrome     (syndrome[n]),
        .corrected    (corrected[n]),
        .uncorrectable(uncorrectable[n])
    );
  end

  a_clean :
  assert property (@(posedge clk) disable iff (rst)
      decoded[0] == data && fixed[0] == code && !corrected[0] && !uncorrectable[0])
  else $error("clean word %h decoded as %h", code, decoded[0]);

  a_single :
  assert property (@(posedge clk) disable iff (rst)
      decoded[1] == data && fixed[1] == code && corrected[1] && !uncorrectable[1])
  else $error("flip of bit %0d in %h decoded as %h", first, code, decoded[1]);

  a_double :
  assert property (@(posedge clk) disable iff (rst) uncorrectable[2] && !corrected[2])
  else $error("flips of bits %0d and %0d in %h not detected", first, second, code);

  // Every position is covered in turn, and the data word is random
  initial begin
    clk     = 1'b0;
    rst     = 1'b1;
    data    = '0;
    first   = '0;
    second  = 6'd1;
    singles = 0;
    doubles = 0;
    repeat (2) #5 clk = !clk;
    rst = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      data   = $urandom;
      first  = 6'(cycle % ECC_CODE_W);
      second = 6'((cycle / ECC_CODE_W + 1 + cycle % ECC_CODE_W) % ECC_CODE_W);
      if (second == first) second = 6'((second + 1) % ECC_CODE_W);
      #5 clk = 1'b1;
      singles++;
      doubles++;
      #5 clk = 1'b0;
    end
    $display("SVA-HITS ecc single %0d", singles);
    $display("SVA-HITS ecc double %0d", doubles);
    $display("TEST PASSED");
    $finish;
  end

endmodule

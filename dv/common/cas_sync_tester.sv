// ============================================================================
// cas_sync_tester.sv : random inputs and resets for cas_sync
// ============================================================================
module cas_sync_tester #(
    parameter int WIDTH  = 4,
    parameter int CYCLES = 2000
) (
    input  logic clk,
    output int   errors,
    output int   checks,
    output logic done
);

  logic             rst;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;

  cas_sync #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .d  (d),
      .q  (q)
  );

  // --------------------------------------------------------------------------
  // Stimulus and checks
  // --------------------------------------------------------------------------
  initial begin
    logic [WIDTH-1:0] model_meta;
    logic [WIDTH-1:0] model_q;

    errors     = 0;
    checks     = 0;
    done       = 1'b0;
    rst        = 1'b1;
    d          = '0;
    model_meta = '0;
    model_q    = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // The first edge applies the reset, so checks start after it
      if (cycle > 0) begin
        checks++;
        if (q !== model_q) begin
          errors++;
          $display("[ERROR] cas_sync cycle %0d: q %b, expected %b", cycle, q, model_q);
        end
      end

      rst = (cycle < 2) || ($urandom_range(0, 199) == 0);
      d   = WIDTH'($urandom);

      if (rst) begin
        model_meta = '0;
        model_q    = '0;
      end else begin
        model_q    = model_meta;
        model_meta = d;
      end
    end

    @(negedge clk);
    done = 1'b1;
  end

endmodule

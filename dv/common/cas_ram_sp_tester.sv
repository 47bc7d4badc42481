// ============================================================================
// cas_ram_sp_tester.sv : random traffic and checks for cas_ram_sp
// ============================================================================
module cas_ram_sp_tester #(
    parameter int DEPTH  = 2048,
    parameter int WIDTH  = 39,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output int   errors,
    output int   checks,
    output logic done
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  cas_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] model          [int];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b++) word[b] = 1'($urandom_range(0, 1));
    return word;
  endfunction

  // Addresses come from a small window at a random base or from the two ends,
  // so that reads hit written words and the top row is used.
  function automatic logic [ADDR_W-1:0] random_addr(int base);
    case ($urandom_range(
        0, 9
    ))
      0:       return ADDR_W'(DEPTH - 1);
      1:       return '0;
      default: return ADDR_W'((base + $urandom_range(0, 15)) % DEPTH);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus and checks
  // --------------------------------------------------------------------------
  initial begin
    int base;
    errors         = 0;
    checks         = 0;
    done           = 1'b0;
    expected_valid = 1'b0;
    ce             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    base           = $urandom_range(0, DEPTH - 1);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Read data or held data from the last read
      if (expected_valid) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          $display("[ERROR] cas_ram_sp %0dx%0d cycle %0d: rdata %h, expected %h", DEPTH, WIDTH,
                   cycle, rdata, expected);
        end
      end

      // Next access
      if (cycle % 500 == 0) base = $urandom_range(0, DEPTH - 1);
      ce    = ($urandom_range(0, 3) != 0);
      we    = 1'($urandom_range(0, 1));
      addr  = random_addr(base);
      wdata = random_word();

      if (ce && we) begin
        model[int'(addr)] = wdata;
        expected_valid    = 1'b0;
      end else if (ce) begin
        expected_valid = model.exists(int'(addr));
        if (expected_valid) expected = model[int'(addr)];
      end
    end

    @(negedge clk);
    ce   = 1'b0;
    done = 1'b1;
  end

endmodule

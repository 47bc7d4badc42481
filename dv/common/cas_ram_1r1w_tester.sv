// ============================================================================
// cas_ram_1r1w_tester.sv : random traffic and checks for cas_ram_1r1w
// ============================================================================
module cas_ram_1r1w_tester #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output int   errors,
    output int   checks,
    output int   collisions,
    output logic done
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  cas_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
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

  // --------------------------------------------------------------------------
  // Stimulus and checks
  // --------------------------------------------------------------------------
  initial begin
    errors         = 0;
    checks         = 0;
    collisions     = 0;
    done           = 1'b0;
    expected_valid = 1'b0;
    we             = 1'b0;
    re             = 1'b0;
    waddr          = '0;
    raddr          = '0;
    wdata          = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Read data, held until the next read
      if (expected_valid) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          $display("[ERROR] cas_ram_1r1w %0dx%0d cycle %0d: rdata %h, expected %h", DEPTH, WIDTH,
                   cycle, rdata, expected);
        end
      end

      // Next access, with a read of the written word one time in four
      we    = 1'($urandom_range(0, 1));
      re    = 1'($urandom_range(0, 1));
      waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      raddr = ($urandom_range(0, 3) == 0) ? waddr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_word();

      // The read sees the memory before this cycle's write
      if (re) begin
        expected_valid = model.exists(int'(raddr));
        if (expected_valid) expected = model[int'(raddr)];
        if (expected_valid && we && waddr == raddr) collisions++;
      end
      if (we) model[int'(waddr)] = wdata;
    end

    @(negedge clk);
    we   = 1'b0;
    re   = 1'b0;
    done = 1'b1;
  end

endmodule

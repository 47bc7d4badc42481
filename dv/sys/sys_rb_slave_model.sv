// ============================================================================
// sys_rb_slave_model.sv : register page stand-in with random ready
// ============================================================================
module sys_rb_slave_model #(
    parameter logic [3:0] PAGE     = 4'h3,
    parameter bit         RESERVED = 1'b0
) (
    input logic               clk,
    input logic               rst,
          cas_regbus_if.slave port,
    input int unsigned        ready_percent
);
  localparam int REGS = 16;

  logic        [31:0] regs       [REGS];
  logic               ready_roll;
  logic               accepted;
  logic        [11:0] offset;
  logic               page_ok;
  int unsigned        writes;

  function automatic logic [31:0] reset_value(int index);
    return {PAGE, 20'h0_0A5A, 8'(index)};
  endfunction

  assign offset     = port.addr[11:0];
  // Ready again in the cycle after a core write is accepted, which the arbiter
  // has promised to the core
  assign port.ready = RESERVED || ready_roll || accepted;
  // The MPU unit also answers the TRAP page and refuses the reserved IRQ page
  assign page_ok    = (PAGE == 4'h4) ? (port.addr[15:12] != 4'h6) : (port.addr[15:12] == PAGE);
  assign port.err   = RESERVED || offset >= 12'h040 || (port.we && offset == 12'h03C) || !page_ok;
  assign port.rdata = (offset < 12'h040) ? regs[offset[5:2]] : 32'hBAD0_BAD0;

  always_ff @(posedge clk) begin
    ready_roll <= ($urandom_range(99) < ready_percent);
    accepted   <= !rst && port.req && port.we && port.ready && !port.err && !port.host;
    if (rst) begin
      for (int r = 0; r < REGS; r++) begin
        regs[r] <= reset_value(r);
      end
      writes <= 0;
    end else if (port.req && port.we && port.ready && port.commit && !port.err) begin
      regs[offset[5:2]] <= port.wdata;
      writes            <= writes + 1;
    end
  end
endmodule

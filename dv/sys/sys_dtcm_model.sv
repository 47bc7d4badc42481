// ============================================================================
// sys_dtcm_model.sv : DTCM host port stand-in with random grants
// ============================================================================
module sys_dtcm_model #(
    parameter int ROW_W = cas_pkg::DTCM_ROW_W_M
) (
    input logic               clk,
    input logic               rst,
          cas_dtcm_if.arbiter port,
    input int unsigned        gnt_percent
);
  import cas_pkg::*;

  localparam int ROWS = 1 << ROW_W;

  logic        [63:0] mem      [DTCM_BANKS][ROWS];
  logic               gnt_roll;
  int unsigned        grants;

  // Initial contents follow the bench pattern, so the reference model knows them
  function automatic logic [7:0] pattern(int unsigned addr);
    return 8'((addr * 13) ^ (addr >> 7) ^ 8'h5A);
  endfunction

  task automatic fill();
    for (int b = 0; b < DTCM_BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        for (int byte_index = 0; byte_index < 8; byte_index++) begin
          mem[b][r][8*byte_index+:8] = pattern(unsigned'(r * 64 + b * 8 + byte_index));
        end
      end
    end
  endtask

  function automatic logic [7:0] peek(int unsigned addr);
    return mem[(addr>>3)&7][addr>>6][8*(addr&7)+:8];
  endfunction

  initial fill();

  always_ff @(posedge clk) begin
    gnt_roll <= ($urandom_range(99) < gnt_percent);
  end

  assign port.gnt = port.req && gnt_roll;

  // A request once the first reset edge has passed means the port ignores
  // the reset. Before that edge the port shows its random start, which must
  // not reach the memory, because the bench fills it before the run.
  logic reset_taken;

  initial reset_taken = 1'b0;

  always @(posedge clk) begin
    reset_taken <= rst;
    if (rst && reset_taken && port.req) $display("[ERROR] DTCM host request during reset");
  end

  assign port.rerr = '0;

  always @(posedge clk) begin
    if (rst) begin
      port.rvalid <= 1'b0;
      grants      <= 0;
    end else begin
      port.rvalid <= port.gnt && (port.rd != '0);
      if (port.gnt) grants <= grants + 1;
    end
    if (port.gnt && !rst) begin
      for (int b = 0; b < DTCM_BANKS; b++) begin
        if (port.bank_sel[b]) begin
          port.rdata[b] <= mem[b][port.row[b]];
          if (!port.rd[b]) begin
            for (int byte_index = 0; byte_index < 8; byte_index++) begin
              if (port.be[b][byte_index]) begin
                mem[b][port.row[b]][8*byte_index+:8] <= port.wdata[b][8*byte_index+:8];
              end
            end
          end
        end else begin
          port.rdata[b] <= 64'hDEAD_BEEF_DEAD_BEEF;
        end
      end
    end
  end
endmodule

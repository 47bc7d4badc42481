// ============================================================================
// sys_itcm_model.sv : ITCM host port stand-in with random latency
// ============================================================================
module sys_itcm_model (
    input logic                  clk,
    input logic                  rst,
          cas_itcm_host_if.fetch port,
    input int unsigned           gnt_percent
);
  localparam int WORDS = 16384;

  logic [31:0] mem        [WORDS];
  logic        gnt_roll;
  int          read_delay;
  logic [31:0] read_word;

  function automatic logic [7:0] pattern(int unsigned addr);
    return 8'((addr * 29) ^ (addr >> 5) ^ 8'hC3);
  endfunction

  function automatic logic [7:0] peek(int unsigned offset);
    return mem[offset>>2][8*(offset&3)+:8];
  endfunction

  initial begin
    for (int w = 0; w < WORDS; w++) begin
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        mem[w][8*byte_index+:8] = pattern(unsigned'(32'h0004_0000 + w * 4 + byte_index));
      end
    end
  end

  always_ff @(posedge clk) begin
    gnt_roll <= ($urandom_range(99) < gnt_percent) && read_delay == 0;
  end

  assign port.gnt = port.req && gnt_roll;

  always @(posedge clk) begin
    if (rst) begin
      read_delay  <= 0;
      port.rvalid <= 1'b0;
    end else begin
      port.rvalid <= 1'b0;
      if (port.gnt && !port.we) begin
        read_word  <= mem[port.addr[15:2]];
        read_delay <= 1 + $urandom_range(2);
      end else if (read_delay == 1) begin
        port.rvalid <= 1'b1;
        port.rdata  <= read_word;
        read_delay  <= 0;
      end else if (read_delay > 1) begin
        read_delay <= read_delay - 1;
      end
      if (port.gnt && port.we) begin
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          if (port.wstrb[byte_index]) begin
            mem[port.addr[15:2]][8*byte_index+:8] <= port.wdata[8*byte_index+:8];
          end
        end
      end
    end
  end
endmodule

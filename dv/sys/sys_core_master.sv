// ============================================================================
// sys_core_master.sv : core side of the register bus for the bench
// ============================================================================
module sys_core_master (
    input logic                clk,
    input logic                rst,
          cas_regbus_if.master port
);
  logic        stream;
  int unsigned stream_done;
  int unsigned busy_cycles;

  initial begin
    stream      = 1'b0;
    port.req    = 1'b0;
    port.we     = 1'b0;
    port.addr   = '0;
    port.wdata  = '0;
    port.priv   = 1'b1;
    port.host   = 1'b0;
    port.commit = 1'b1;
    stream_done = 0;
    busy_cycles = 0;
  end

  // One access, held until ready
  task automatic access (input logic we, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic priv, output logic err, output logic [31:0] rdata);
    @(posedge clk);
    port.req   <= 1'b1;
    port.we    <= we;
    port.addr  <= addr;
    port.wdata <= wdata;
    port.priv  <= priv;
    forever begin
      @(posedge clk);
      if (port.ready) begin
        break;
      end
    end
    err   = port.err;
    rdata = port.rdata;
    port.req <= 1'b0;
  endtask

  // Back-to-back accesses to loop registers 0 to 7, one request every cycle
  task automatic run_stream(input int unsigned accesses);
    stream_done = 0;
    @(posedge clk);
    port.req   <= 1'b1;
    port.we    <= 1'b1;
    port.addr  <= 16'h3000;
    port.wdata <= $urandom;
    port.priv  <= 1'b1;
    while (stream_done < accesses) begin
      @(posedge clk);
      busy_cycles++;
      if (port.ready) begin
        stream_done++;
        port.we    <= 1'($urandom_range(1));
        port.addr  <= 16'h3000 | 16'({$urandom_range(7), 2'b00});
        port.wdata <= $urandom;
      end
    end
    port.req <= 1'b0;
  endtask
endmodule

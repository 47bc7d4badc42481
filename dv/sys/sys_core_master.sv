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
  int unsigned promised_writes;
  int unsigned broken_promises;

  initial begin
    stream          = 1'b0;
    port.req        = 1'b0;
    port.we         = 1'b0;
    port.addr       = '0;
    port.wdata      = '0;
    port.priv       = 1'b1;
    port.host       = 1'b0;
    port.commit     = 1'b1;
    stream_done     = 0;
    busy_cycles     = 0;
    promised_writes = 0;
    broken_promises = 0;
  end

  // One access, held until ready. As in the LSU, a write is first asked with
  // commit low and commits in the promised cycle after a ready without error.
  task automatic access (input logic we, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic priv, output logic err, output logic [31:0] rdata);
    @(posedge clk);
    port.req    <= 1'b1;
    port.we     <= we;
    port.addr   <= addr;
    port.wdata  <= wdata;
    port.priv   <= priv;
    port.commit <= 1'b0;
    forever begin
      @(posedge clk);
      if (port.ready) begin
        break;
      end
    end
    err   = port.err;
    rdata = port.rdata;
    if (we && !err) begin
      port.commit <= 1'b1;
      @(posedge clk);
      promised_writes++;
      if (!port.promise || !port.ready || port.err) begin
        broken_promises++;
      end
    end
    port.req    <= 1'b0;
    port.commit <= 1'b1;
  endtask

  // Back-to-back accesses to loop registers 0 to 7, one request every cycle.
  // A write commits in its promised cycle, as in access.
  task automatic run_stream(input int unsigned accesses);
    logic promised;
    logic next;
    stream_done = 0;
    promised    = 1'b0;
    @(posedge clk);
    port.req    <= 1'b1;
    port.we     <= 1'b1;
    port.addr   <= 16'h3000;
    port.wdata  <= $urandom;
    port.priv   <= 1'b1;
    port.commit <= 1'b0;
    while (stream_done < accesses) begin
      @(posedge clk);
      busy_cycles++;
      next = 1'b0;
      if (promised) begin
        promised_writes++;
        if (!port.promise || !port.ready || port.err) begin
          broken_promises++;
        end
        promised = 1'b0;
        next     = 1'b1;
      end else if (port.ready && port.we && !port.err) begin
        promised = 1'b1;
        port.commit <= 1'b1;
      end else if (port.ready) begin
        next = 1'b1;
      end
      if (next) begin
        stream_done++;
        port.we     <= 1'($urandom_range(1));
        port.addr   <= 16'h3000 | 16'({$urandom_range(7), 2'b00});
        port.wdata  <= $urandom;
        port.commit <= 1'b0;
      end
    end
    port.req    <= 1'b0;
    port.commit <= 1'b1;
  endtask
endmodule

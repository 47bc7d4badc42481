// ============================================================================
// cas_tb_host.svh : host AXI4 master with random backpressure
// ============================================================================

// Every channel is driven at the falling edge and its handshake is judged a
// moment later, so the transfer happens at the next rising edge and the bench
// never races the design's own registers.
class cas_host;
  localparam int SETTLE = 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  // No handshake of the port waits this long in a working design, so a longer
  // wait ends the test at once instead of at the bench's cycle watchdog
  localparam int WAIT_LIMIT = 100_000;

  virtual cas_tb_axi_if       vif;
  int unsigned                state;
  int                         stall_percent;
  logic                 [3:0] next_id;
  int                         errors;
  int                         beats;

  function new(virtual cas_tb_axi_if vif, int seed);
    this.vif = vif;
    state    = 32'(seed) * 32'd1103515245 + 32'd12345;
    if (state == 0) state = 1;
    stall_percent = 30;
    next_id       = '0;
    errors        = 0;
    beats         = 0;
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function int gap();
    if (int'(next() % 100) >= stall_percent) return 0;
    return 1 + int'(next() % 3);
  endfunction

  function bit ready_now();
    return int'(next() % 100) >= stall_percent;
  endfunction

  // --------------------------------------------------------------------------
  // Bursts
  // --------------------------------------------------------------------------
  // Counts the cycles of one handshake and ends the test past the limit
  function automatic void waited(ref int cycles, input string what);
    cycles++;
    if (cycles > WAIT_LIMIT) begin
      $display("[ERROR] host: no %s handshake within %0d cycles", what, WAIT_LIMIT);
      $display("TEST FAILED: host port wait watchdog");
      $finish;
    end
  endfunction

  task automatic write_burst(logic [31:0] addr, logic [31:0] data[$], logic [3:0] strobes[$],
                             output logic [1:0] resp, input logic [2:0] size = 3'd2,
                             input logic [1:0] burst = 2'd1, input bit immediate = 0);
    logic [3:0] id = next_id;
    int b_cycles = 0;
    next_id++;
    if (!immediate) @(negedge vif.clk);
    fork
      begin : address
        int aw_cycles = 0;
        if (!immediate) repeat (gap()) @(negedge vif.clk);
        vif.awid    = id;
        vif.awaddr  = addr;
        vif.awlen   = 8'(data.size() - 1);
        vif.awsize  = size;
        vif.awburst = burst;
        vif.awvalid = 1'b1;
        forever begin
          #(SETTLE);
          if (vif.awready) break;
          waited(aw_cycles, "write address");
          @(negedge vif.clk);
        end
        @(negedge vif.clk);
        vif.awvalid = 1'b0;
      end
      begin : write_data
        foreach (data[index]) begin
          int w_cycles = 0;
          if (!immediate || index > 0) repeat (gap()) @(negedge vif.clk);
          vif.wdata  = data[index];
          vif.wstrb  = strobes[index];
          vif.wlast  = (index == data.size() - 1);
          vif.wvalid = 1'b1;
          forever begin
            #(SETTLE);
            if (vif.wready) break;
            waited(w_cycles, "write data");
            @(negedge vif.clk);
          end
          @(negedge vif.clk);
          vif.wvalid = 1'b0;
          beats++;
        end
      end
    join
    forever begin
      vif.bready = ready_now();
      #(SETTLE);
      if (vif.bvalid && vif.bready) break;
      waited(b_cycles, "write response");
      @(negedge vif.clk);
    end
    resp = vif.bresp;
    if (vif.bid !== id) begin
      errors++;
      $display("[ERROR] host: write response ID %0h, expected %0h", vif.bid, id);
    end
    @(negedge vif.clk);
    vif.bready = 1'b0;
  endtask

  task automatic read_burst(logic [31:0] addr, int count, output logic [31:0] data[$],
                            output logic [1:0] resp[$], input logic [2:0] size = 3'd2,
                            input logic [1:0] burst = 2'd1, input bit immediate = 0);
    logic [3:0] id = next_id;
    next_id++;
    data.delete();
    resp.delete();
    if (!immediate) @(negedge vif.clk);
    fork
      begin : address
        int ar_cycles = 0;
        if (!immediate) repeat (gap()) @(negedge vif.clk);
        vif.arid    = id;
        vif.araddr  = addr;
        vif.arlen   = 8'(count - 1);
        vif.arsize  = size;
        vif.arburst = burst;
        vif.arvalid = 1'b1;
        forever begin
          #(SETTLE);
          if (vif.arready) break;
          waited(ar_cycles, "read address");
          @(negedge vif.clk);
        end
        @(negedge vif.clk);
        vif.arvalid = 1'b0;
      end
      begin : read_data
        int r_cycles = 0;
        while (data.size() < count) begin
          vif.rready = ready_now();
          #(SETTLE);
          if (vif.rvalid && vif.rready) begin
            data.push_back(vif.rdata);
            resp.push_back(vif.rresp);
            if (vif.rid !== id) begin
              errors++;
              $display("[ERROR] host: read data ID %0h, expected %0h", vif.rid, id);
            end
            if (vif.rlast !== (data.size() == count)) begin
              errors++;
              $display("[ERROR] host: RLAST %b on beat %0d of %0d", vif.rlast, data.size(), count);
            end
            r_cycles = 0;
          end else begin
            waited(r_cycles, "read data");
          end
          @(negedge vif.clk);
        end
        vif.rready = 1'b0;
      end
    join
  endtask

  // --------------------------------------------------------------------------
  // Words
  // --------------------------------------------------------------------------
  task automatic write32(logic [31:0] addr, logic [31:0] value, output logic [1:0] resp);
    logic [31:0] data[$];
    logic [3:0] strobes[$];
    data.push_back(value);
    strobes.push_back(4'hF);
    write_burst(addr, data, strobes, resp);
  endtask

  task automatic read32(logic [31:0] addr, output logic [31:0] value, output logic [1:0] resp);
    logic [31:0] data [$];
    logic [ 1:0] resps[$];
    read_burst(addr, 1, data, resps);
    value = data[0];
    resp  = resps[0];
  endtask

  // Must-succeed forms
  task automatic poke(logic [31:0] addr, logic [31:0] value);
    logic [1:0] resp;
    write32(addr, value, resp);
    if (resp !== RESP_OKAY) begin
      errors++;
      $display("[ERROR] host: write of %08h to %08h got response %0d", value, addr, resp);
    end
  endtask

  task automatic peek(logic [31:0] addr, output logic [31:0] value);
    logic [1:0] resp;
    read32(addr, value, resp);
    if (resp !== RESP_OKAY) begin
      errors++;
      $display("[ERROR] host: read of %08h got response %0d", addr, resp);
    end
  endtask

  // Word blocks in INCR bursts of random length that stay inside 4 KiB
  task automatic write_words(logic [31:0] addr, logic [31:0] words[$]);
    int index = 0;
    while (index < words.size()) begin
      logic [31:0] chunk[$];
      logic [3:0] strobes[$];
      logic [1:0] resp;
      logic [31:0] beat_addr = addr + 32'(4 * index);
      int room = int'((32'h1000 - (beat_addr & 32'hFFF)) >> 2);
      int length = 1 + int'(next() % 16);
      if (length > room) length = room;
      if (length > words.size() - index) length = words.size() - index;
      for (int beat = 0; beat < length; beat++) begin
        chunk.push_back(words[index+beat]);
        strobes.push_back(4'hF);
      end
      write_burst(beat_addr, chunk, strobes, resp);
      if (resp !== RESP_OKAY) begin
        errors++;
        $display("[ERROR] host: burst write at %08h got response %0d", beat_addr, resp);
      end
      index += length;
    end
  endtask

  task automatic read_words(logic [31:0] addr, int count, output logic [31:0] words[$]);
    int index = 0;
    words.delete();
    while (index < count) begin
      logic [31:0] chunk[$];
      logic [1:0] resps[$];
      logic [31:0] beat_addr = addr + 32'(4 * index);
      int room = int'((32'h1000 - (beat_addr & 32'hFFF)) >> 2);
      int length = 1 + int'(next() % 16);
      if (length > room) length = room;
      if (length > count - index) length = count - index;
      read_burst(beat_addr, length, chunk, resps);
      foreach (chunk[beat]) begin
        words.push_back(chunk[beat]);
        if (resps[beat] !== RESP_OKAY) begin
          errors++;
          $display("[ERROR] host: burst read at %08h got response %0d", beat_addr, resps[beat]);
        end
      end
      index += length;
    end
  endtask
endclass

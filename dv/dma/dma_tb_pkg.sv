// ============================================================================
// dma_tb_pkg.sv : DMA bench memories, bus models and reference
// ============================================================================
package dma_tb_pkg;

  // ==========================================================================
  // Constants of the descriptor and register page
  // ==========================================================================
  localparam bit [31:0] DMA_PAGE = 32'h8000;
  localparam bit [31:0] REG_CTRL = 32'h00;
  localparam bit [31:0] REG_STATUS = 32'h04;
  localparam bit [31:0] REG_DESC_PTR = 32'h08;
  localparam bit [31:0] REG_CUR_DESC = 32'h0C;
  localparam bit [31:0] REG_ERR_ADDR = 32'h10;
  localparam bit [31:0] REG_DOMAIN = 32'h14;
  localparam bit [31:0] REG_WEIGHT = 32'h18;

  localparam int CAUSE_NONE = 0;
  localparam int CAUSE_ABORT = 1;
  localparam int CAUSE_DESC_PTR = 2;
  localparam int CAUSE_FORMAT = 3;
  localparam int CAUSE_RANGE = 4;
  localparam int CAUSE_MPU_DTCM = 5;
  localparam int CAUSE_MPU_SYSTEM = 6;
  localparam int CAUSE_BUS_READ = 7;
  localparam int CAUSE_BUS_WRITE = 8;

  localparam bit TO_SYS = 1'b0;
  localparam bit TO_TCM = 1'b1;

  function automatic bit [31:0] chan_reg(int chan, bit [31:0] offset);
    return DMA_PAGE + 32'(chan) * 32'h40 + offset;
  endfunction

  // Contents of system memory never written
  function automatic bit [63:0] pattern(bit [31:0] addr);
    return {addr ^ 32'h5A5A_0000, ~addr};
  endfunction

  // ==========================================================================
  // Random numbers, one stream per bench
  // ==========================================================================
  class rng_c;
    bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h9E37_79B9, seed} ^ 64'hD1B5_4A32_D192_ED03;
    endfunction

    function bit [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[31:0];
    endfunction

    function int below(int limit);
      return int'(next() % 32'(limit));
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Descriptor and reference
  // ==========================================================================
  class desc_c;
    bit [31:0] src;
    bit [31:0] dst;
    bit [31:0] len;
    bit [15:0] rows;
    bit [31:0] src_stride;
    bit [31:0] dst_stride;
    bit        dir;
    bit        irq;
    bit        last;
    bit [31:0] next;

    function bit [63:0] word(int index);
      case (index)
        0: return {dst, src};
        1: return {16'h0, rows, len};
        2: return {dst_stride, src_stride};
        default: return {next, 29'h0, last, irq, dir};
      endcase
    endfunction
  endclass

  class memory_c;
    bit [63:0] words[bit [28:0]];
    bit        system;

    function new(bit system);
      this.system = system;
    endfunction

    function bit [63:0] read(bit [31:0] addr);
      if (words.exists(addr[31:3])) return words[addr[31:3]];
      return system ? pattern(addr) : 64'h0;
    endfunction

    function void write(bit [31:0] addr, bit [63:0] data);
      words[addr[31:3]] = data;
    endfunction
  endclass

  // Applies one descriptor to the model memories
  function automatic void reference_copy(desc_c d, memory_c tcm, memory_c sys);
    memory_c from = (d.dir == TO_TCM) ? sys : tcm;
    memory_c to = (d.dir == TO_TCM) ? tcm : sys;
    for (int r = 0; r < int'(d.rows); r++) begin
      for (int w = 0; w < int'(d.len / 8); w++) begin
        to.write(d.dst + 32'(r) * d.dst_stride + 32'(w) * 8, from.read(
                 d.src + 32'(r) * d.src_stride + 32'(w) * 8));
      end
    end
  endfunction

  // ==========================================================================
  // AXI4 memory with latency, backpressure, interleaving and errors
  // ==========================================================================
  typedef struct {
    bit [1:0]  id;
    bit [31:0] addr;
    int        beats;
    int        sent;
    longint    due;
  } burst_t;

  class axi_memory_c;
    virtual dma_tb_if        vif;
    memory_c                 mem;
    rng_c                    rng;
    int                      latency_min            = 2;
    int                      latency_max            = 12;
    int                      ready_percent          = 70;
    bit                      aw_hold;
    bit                      stuck;
    // Takes addresses and write data but sends no read beat and no response
    bit                      mute;
    int                      gap_percent            = 20;
    bit               [31:0] err_first     [$];
    bit               [31:0] err_last      [$];
    burst_t                  reads         [4] [$];
    burst_t                  writes        [$];
    bit               [63:0] wbeats        [$];
    burst_t                  responses     [4] [$];
    int                      reads_out;
    int                      writes_out;
    int                      reads_max;
    int                      writes_max;
    int                      beats_read;
    int                      beats_written;
    bit                      r_busy;
    int                      r_id;
    bit                      bursts_bad;

    function new(virtual dma_tb_if vif, memory_c mem, rng_c rng);
      this.vif = vif;
      this.mem = mem;
      this.rng = rng;
    endfunction

    function bit in_error(bit [31:0] addr);
      foreach (err_first[i]) if (addr >= err_first[i] && addr <= err_last[i]) return 1'b1;
      return 1'b0;
    endfunction

    function void clear();
      foreach (reads[i]) reads[i].delete();
      writes.delete();
      wbeats.delete();
      foreach (responses[i]) responses[i].delete();
      reads_out  = 0;
      writes_out = 0;
      r_busy     = 1'b0;
    endfunction

    function longint due();
      return vif.cycle + longint'(latency_min + rng.below(latency_max - latency_min + 1));
    endfunction

    task automatic run();
      int       choices[$];
      bit [1:0] pick;
      vif.arready = 1'b0;
      vif.awready = 1'b0;
      vif.wready  = 1'b0;
      vif.rvalid  = 1'b0;
      vif.bvalid  = 1'b0;
      vif.rlast   = 1'b0;
      vif.rresp   = 2'b00;
      vif.bresp   = 2'b00;
      vif.rid     = '0;
      vif.bid     = '0;
      vif.rdata   = '0;
      forever begin
        @(negedge vif.clk);
        if (vif.rst) begin
          clear();
        end else begin
          // Handshakes of this cycle
          if (vif.arvalid && vif.arready) begin
            if (vif.arsize != 3'd3 || vif.arburst != 2'b01) bursts_bad = 1'b1;
            reads[vif.arid].push_back('{vif.arid, vif.araddr, int'(vif.arlen) + 1, 0, due()});
            reads_out++;
          end
          if (vif.awvalid && vif.awready) begin
            if (vif.awsize != 3'd3 || vif.awburst != 2'b01) bursts_bad = 1'b1;
            writes.push_back('{vif.awid, vif.awaddr, int'(vif.awlen) + 1, 0, 0});
            writes_out++;
          end
          if (vif.wvalid && vif.wready) begin
            if (vif.wstrb != 8'hFF) bursts_bad = 1'b1;
            wbeats.push_back(vif.wdata);
          end
          if (vif.rvalid && vif.rready) begin
            beats_read++;
            reads[r_id][0].sent++;
            if (reads[r_id][0].sent == reads[r_id][0].beats) begin
              void'(reads[r_id].pop_front());
              reads_out--;
            end
          end
          if (vif.bvalid && vif.bready) begin
            void'(responses[vif.bid].pop_front());
            writes_out--;
          end
          reads_max  = (reads_out > reads_max) ? reads_out : reads_max;
          writes_max = (writes_out > writes_max) ? writes_out : writes_max;

          // Whole write bursts go to memory in request order
          while (writes.size() > 0 && wbeats.size() >= writes[0].beats) begin
            burst_t b = writes.pop_front();
            bit bad = 1'b0;
            for (int i = 0; i < b.beats; i++) bad |= in_error(b.addr + 32'(i * 8));
            for (int i = 0; i < b.beats; i++) begin
              bit [63:0] data = wbeats.pop_front();
              if (!bad) mem.write(b.addr + 32'(i * 8), data);
              beats_written++;
            end
            b.due  = due();
            b.sent = bad;
            responses[b.id].push_back(b);
          end
        end

        @(posedge vif.clk);
        #1;
        if (vif.rst) begin
          vif.arready = 1'b0;
          vif.awready = 1'b0;
          vif.wready  = 1'b0;
          vif.rvalid  = 1'b0;
          vif.bvalid  = 1'b0;
          continue;
        end
        vif.arready = !stuck && rng.chance(ready_percent);
        vif.awready = !stuck && rng.chance(aw_hold ? 0 : ready_percent);
        vif.wready  = !stuck && rng.chance(ready_percent);

        // Read beats, interleaved across channels
        choices.delete();
        for (int i = 0; i < 4; i++) begin
          if (reads[i].size() > 0 && reads[i][0].due <= vif.cycle) choices.push_back(i);
        end
        vif.rvalid = 1'b0;
        if (choices.size() > 0 && !mute && !rng.chance(gap_percent)) begin
          pick       = 2'(choices[rng.below(choices.size())]);
          r_id       = pick;
          vif.rvalid = 1'b1;
          vif.rid    = pick;
          vif.rdata  = mem.read(reads[pick][0].addr + 32'(reads[pick][0].sent * 8));
          vif.rresp  = in_error(reads[pick][0].addr + 32'(reads[pick][0].sent * 8)) ? 2'b10 : 2'b00;
          vif.rlast  = reads[pick][0].sent == reads[pick][0].beats - 1;
        end

        // Write responses, any channel order
        choices.delete();
        for (int i = 0; i < 4; i++) begin
          if (responses[i].size() > 0 && responses[i][0].due <= vif.cycle) choices.push_back(i);
        end
        vif.bvalid = 1'b0;
        if (choices.size() > 0 && !mute && !rng.chance(gap_percent)) begin
          pick       = 2'(choices[rng.below(choices.size())]);
          vif.bvalid = 1'b1;
          vif.bid    = pick;
          vif.bresp  = responses[pick][0].sent ? 2'b10 : 2'b00;
        end
      end
    endtask
  endclass

  // ==========================================================================
  // AHB5 memory with wait states and two-cycle error responses
  // ==========================================================================
  class ahb_memory_c;
    virtual dma_tb_if        vif;
    memory_c                 mem;
    rng_c                    rng;
    int                      wait_max         = 2;
    // Wait states of the first transfer of a burst, in place of a random count
    int                      first_wait;
    bit               [31:0] err_first   [$];
    bit               [31:0] err_last    [$];
    bit                      data_active;
    bit               [31:0] data_addr;
    bit                      data_write;
    int                      data_wait;
    bit                      data_err;
    bit                      err_second;
    int                      transfers;
    bit                      bursts_bad;
    bit                      stuck;
    bit               [31:0] accepted    [$];

    function new(virtual dma_tb_if vif, memory_c mem, rng_c rng);
      this.vif = vif;
      this.mem = mem;
      this.rng = rng;
    endfunction

    function bit in_error(bit [31:0] addr);
      foreach (err_first[i]) if (addr >= err_first[i] && addr <= err_last[i]) return 1'b1;
      return 1'b0;
    endfunction

    task automatic run();
      bit [63:0] word;
      bit        hready_now;
      vif.hready = 1'b1;
      vif.hresp  = 1'b0;
      vif.hrdata = '0;
      forever begin
        @(negedge vif.clk);
        hready_now = vif.hready;
        if (vif.rst) begin
          data_active = 1'b0;
        end else if (hready_now) begin
          if (data_active && data_write && !data_err) begin
            word = mem.read({data_addr[31:3], 3'b000});
            if (data_addr[2]) word[63:32] = vif.hwdata;
            else word[31:0] = vif.hwdata;
            mem.write({data_addr[31:3], 3'b000}, word);
          end
          data_active = vif.htrans[1];
          if (data_active) begin
            if (vif.hsize != 3'b010) bursts_bad = 1'b1;
            transfers++;
            accepted.push_back(vif.haddr);
            data_addr  = vif.haddr;
            data_write = vif.hwrite;
            data_wait  = (first_wait > 0 && vif.htrans == 2'b10) ? first_wait :
                rng.below(wait_max + 1);
            data_err   = in_error(vif.haddr);
            err_second = 1'b0;
          end
        end

        @(posedge vif.clk);
        #1;
        if (vif.rst || !data_active) begin
          vif.hready = 1'b1;
          vif.hresp  = 1'b0;
        end else if (stuck) begin
          vif.hready = 1'b0;
          vif.hresp  = 1'b0;
        end else if (data_wait > 0) begin
          vif.hready = 1'b0;
          vif.hresp  = 1'b0;
          data_wait--;
        end else if (data_err) begin
          vif.hready = err_second;
          vif.hresp  = 1'b1;
          err_second = 1'b1;
        end else begin
          vif.hready = 1'b1;
          vif.hresp  = 1'b0;
          word       = mem.read({data_addr[31:3], 3'b000});
          vif.hrdata = data_addr[2] ? word[63:32] : word[31:0];
        end
      end
    endtask
  endclass

endpackage

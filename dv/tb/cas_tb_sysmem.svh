// ============================================================================
// cas_tb_sysmem.svh : system memory slave on the system master port
// ============================================================================

// Like the host, the slave drives at the falling edge and judges each
// handshake a moment later, so the transfer happens at the next rising edge.
class cas_sysmem;
  localparam int SETTLE = 1;
  localparam int CHANNELS = 4;
  localparam int IDS = 8;
  localparam logic [2:0] REFILL_ID = cas_pkg::SYS_ID_REFILL;
  localparam int MAX_OUTSTANDING = 16;
  localparam logic [31:0] SYSTEM_BASE = cas_pkg::WIN_SIZE;

  typedef struct {
    logic [2:0]  id;
    logic [31:0] addr;
    int          beats;
    int          done;
    longint      due;
    longint      taken;
  } burst_t;

  // A line refill taken by the slave
  typedef struct {
    logic [31:0] addr;
    logic        priv;
    longint      cycle;
  } refill_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strobes;
    logic        last;
  } beat_t;

  virtual cas_tb_dma_if        vif;
  virtual cas_tb_ctl_if        ctl;
  logic                 [63:0] words[logic                    [28:0]];
  int unsigned                 state;
  int                          errors;
  longint                      cycle;

  // Timing knobs
  int                          stall_percent;
  int                          latency_min;
  int                          latency_max;
  int                          interleave_percent;
  int                          ahb_wait_max;

  // Outstanding bursts
  burst_t                      reads              [       $];
  burst_t                      writes             [       $];
  burst_t                      responses          [       $];
  beat_t                       write_beats        [       $];
  int                          read_current;
  bit                          read_shown;
  int                          response_current;

  // AHB data phase
  bit                          phase_valid;
  bit                          phase_write;
  logic                 [31:0] phase_addr;
  int                          phase_wait;
  bit                          phase_instr;
  int                          phase_error;
  longint                      refill_taken;

  // Statistics and byte counts per address range
  int                          max_reads;
  int                          max_dma_reads;
  int                          max_writes;
  longint                      beats_by_id        [IDS];

  // Code lines that answer an instruction read with an error, and the refills seen
  bit                          error_lines        [logic [26:0]];
  refill_t                     refills            [$];
  int                          refill_outstanding;
  int                          max_refills;
  bit                          refill_hold;
  // Refills of these lines are held as refill_hold holds them all
  bit                          refill_hold_lines  [logic [26:0]];
  // Lines that no refill may read, such as lines past an executable region
  logic                 [31:0] refill_forbid_base;
  logic                 [31:0] refill_forbid_limit;
  // More such ranges, each a base and a limit
  logic                 [31:0] refill_forbid_more [$][2];
  longint                      refill_latency_max;
  longint                      bytes_by_range     [CHANNELS];
  logic                 [31:0] range_base         [CHANNELS];
  logic                 [31:0] range_size         [CHANNELS];

  function new(virtual cas_tb_dma_if vif, virtual cas_tb_ctl_if ctl, int seed);
    this.vif = vif;
    this.ctl = ctl;
    state    = 32'(seed) * 32'd69069 + 32'd977;
    if (state == 0) state = 1;
    stall_percent      = 20;
    latency_min        = 2;
    latency_max        = 12;
    interleave_percent = 30;
    ahb_wait_max       = 2;
    foreach (range_base[index]) begin
      range_base[index] = '0;
      range_size[index] = '0;
    end
    refill_hold = 0;
    refill_forbid_base  = '0;
    refill_forbid_limit = '0;
    clear();
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function bit chance(int percent);
    return int'(next() % 100) < percent;
  endfunction

  function longint latency();
    return longint'(latency_min + int'(next() % (latency_max - latency_min + 1)));
  endfunction

  function void error(string text);
    errors++;
    if (errors < 20) $display("[ERROR] system memory: %s", text);
  endfunction

  function void clear();
    reads.delete();
    writes.delete();
    responses.delete();
    write_beats.delete();
    read_current     = -1;
    read_shown       = 0;
    response_current = -1;
    phase_valid      = 0;
    phase_error      = 0;
    refill_outstanding = 0;
    max_refills      = 0;
    refill_latency_max = 0;
    max_reads        = 0;
    max_dma_reads    = 0;
    max_writes       = 0;
    foreach (beats_by_id[index]) begin
      beats_by_id[index]    = 0;
      bytes_by_range[index] = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Memory array
  // --------------------------------------------------------------------------
  // A word never written reads as a pattern of its own address.
  function logic [63:0] read64(logic [31:0] addr);
    if (!words.exists(addr[31:3])) return {addr ^ 32'hC0DE_0000, ~addr};
    return words[addr[31:3]];
  endfunction

  function void write64(logic [31:0] addr, logic [63:0] data, logic [7:0] strobes);
    logic [63:0] value = read64(addr);
    for (int lane = 0; lane < 8; lane++) if (strobes[lane]) value[8*lane+:8] = data[8*lane+:8];
    words[addr[31:3]] = value;
  endfunction

  function void count_bytes(logic [31:0] addr, int bytes);
    foreach (range_base[index]) begin
      if (range_size[index] != 0 && addr >= range_base[index] &&
          addr - range_base[index] < range_size[index])
        bytes_by_range[index] += bytes;
    end
  endfunction

  function void check_burst(string kind, logic [31:0] addr, logic [7:0] len, logic [2:0] size,
                            logic [1:0] burst);
    if (burst !== 2'd1)
      error($sformatf("%s burst at %08h has type %0d, not INCR", kind, addr, burst));
    if (size !== 3'd3)
      error($sformatf("%s burst at %08h has size %0d, not 8 bytes", kind, addr, size));
    if (addr[2:0] != 0) error($sformatf("%s burst at %08h is not 8-byte aligned", kind, addr));
    if (addr < SYSTEM_BASE)
      error($sformatf("%s burst at %08h is inside the block window", kind, addr));
    if (int'(addr[5:0]) + 8 * (int'(len) + 1) > 64)
      error($sformatf("%s burst at %08h of %0d beats crosses 64 bytes", kind, addr, len + 1));
  endfunction

  function bit error_line(logic [31:0] addr);
    return error_lines.exists(addr[31:5]);
  endfunction

  // The DMA reads and writes data unprivileged, and a refill reads one aligned line
  function void check_prot(string kind, logic [2:0] id, logic [31:0] addr, logic [7:0] len,
                           logic [2:0] prot);
    if (id == REFILL_ID) begin
      if (prot[2:1] !== 2'b10)
        error($sformatf("refill at %08h has PROT %03b", addr, prot));
      if (addr[4:0] != 0 || len != 8'd3)
        error($sformatf("refill at %08h of %0d beats is not one aligned line", addr, len + 1));
      if (kind != "read") error($sformatf("write at %08h with the refill ID", addr));
    end else begin
      if (prot !== 3'b000) error($sformatf("%s at %08h has PROT %03b", kind, addr, prot));
      if (id >= 3'(CHANNELS)) error($sformatf("%s at %08h has ID %0d", kind, addr, id));
    end
  endfunction

  function bit refill_forbidden(logic [31:0] addr);
    if (addr >= refill_forbid_base && addr < refill_forbid_limit) return 1;
    foreach (refill_forbid_more[index])
      if (addr >= refill_forbid_more[index][0] && addr < refill_forbid_more[index][1]) return 1;
    return 0;
  endfunction

  // The slave holds the data of a refill of this address
  function bit refill_held(logic [31:0] addr);
    return refill_hold || refill_hold_lines.exists(addr[31:5]);
  endfunction

  function void note_refill(logic [31:0] addr, logic priv);
    if (refill_forbidden(addr))
      error($sformatf("refill of %08h, which the MPU does not let execute", addr));
    refills.push_back('{addr, priv, cycle});
    refill_outstanding++;
    if (refill_outstanding > max_refills) max_refills = refill_outstanding;
    if (refill_outstanding > 2)
      error($sformatf("%0d refills outstanding at %08h", refill_outstanding, addr));
  endfunction

  // First burst of each ID whose latency has run out
  function void ready_bursts(ref burst_t pending[$], output int picks[$]);
    bit seen[IDS];
    picks.delete();
    foreach (seen[index]) seen[index] = 0;
    foreach (pending[index]) begin
      if (seen[pending[index].id]) continue;
      seen[pending[index].id] = 1;
      if (pending[index].due <= cycle) picks.push_back(index);
    end
  endfunction

  // --------------------------------------------------------------------------
  // AXI4 slave of build M
  // --------------------------------------------------------------------------
  task automatic run_axi();
    forever begin
      @(negedge vif.clk);
      cycle++;
      if (ctl.rst_n !== 1'b1) begin
        clear();
        vif.idle();
        continue;
      end
      drive_axi();
      #(SETTLE);
      take_axi();
    end
  endtask

  function void drive_axi();
    int picks[$];
    vif.awready = (writes.size() + responses.size() < MAX_OUTSTANDING) && !chance(stall_percent);
    vif.arready = (reads.size() < MAX_OUTSTANDING) && !chance(stall_percent);
    vif.wready  = (write_beats.size() < 64) && !chance(stall_percent);

    // Read data, interleaved between IDs at random
    if (!read_shown) begin
      if (read_current < 0 || chance(interleave_percent)) begin
        int choice = int'(next() % 16);
        int kept[$];
        ready_bursts(reads, picks);
        foreach (picks[index]) begin
          if (reads[picks[index]].id != REFILL_ID || !refill_held(reads[picks[index]].addr))
            kept.push_back(picks[index]);
        end
        read_current = (kept.size() == 0) ? -1 : kept[choice%kept.size()];
      end
      if (read_current >= 0 && !chance(stall_percent)) begin
        burst_t burst = reads[read_current];
        vif.rid    = burst.id;
        vif.rdata  = read64(burst.addr + 32'(8 * burst.done));
        vif.rresp  = (burst.id == REFILL_ID && error_line(burst.addr)) ? 2'b10 : 2'b00;
        vif.rlast  = (burst.done == burst.beats - 1);
        read_shown = 1;
      end
    end
    vif.rvalid = read_shown;

    // Write responses in any order between IDs
    if (response_current < 0) begin
      ready_bursts(responses, picks);
      if (picks.size() != 0 && !chance(stall_percent)) begin
        int choice = int'(next() % 16);
        response_current = picks[choice%picks.size()];
        vif.bid          = responses[response_current].id;
        vif.bresp        = 2'b00;
      end
    end
    vif.bvalid = (response_current >= 0);
  endfunction

  function void take_axi();
    if (vif.awvalid === 1'b1 && vif.awready) begin
      burst_t burst = '{vif.awid, vif.awaddr, int'(vif.awlen) + 1, 0, 0, cycle};
      check_burst("write", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      check_prot("write", vif.awid, vif.awaddr, vif.awlen, vif.awprot);
      writes.push_back(burst);
    end
    if (vif.arvalid === 1'b1 && vif.arready) begin
      burst_t burst = '{vif.arid, vif.araddr, int'(vif.arlen) + 1, 0, cycle + latency(), cycle};
      check_burst("read", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
      check_prot("read", vif.arid, vif.araddr, vif.arlen, vif.arprot);
      if (vif.arid == REFILL_ID) note_refill(vif.araddr, vif.arprot[0]);
      reads.push_back(burst);
    end
    if (vif.wvalid === 1'b1 && vif.wready)
      write_beats.push_back('{vif.wdata, vif.wstrb, vif.wlast});
    if (writes.size() + responses.size() > max_writes)
      max_writes = writes.size() + responses.size();
    if (reads.size() > max_reads) max_reads = reads.size();
    begin
      int dma_reads = 0;
      foreach (reads[index]) if (reads[index].id != REFILL_ID) dma_reads++;
      if (dma_reads > max_dma_reads) max_dma_reads = dma_reads;
    end

    // Write beats in address order, as AXI4 has no write data ID
    while (write_beats.size() != 0 && writes.size() != 0) begin
      beat_t beat = write_beats.pop_front();
      logic [31:0] addr = writes[0].addr + 32'(8 * writes[0].done);
      if (beat.strobes !== 8'hFF)
        error($sformatf("write beat at %08h has strobes %02h", addr, beat.strobes));
      if (beat.last !== (writes[0].done == writes[0].beats - 1))
        error($sformatf(
              "WLAST %b on beat %0d of %0d at %08h",
              beat.last,
              writes[0].done + 1,
              writes[0].beats,
              writes[0].addr
              ));
      write64(addr, beat.data, beat.strobes);
      beats_by_id[writes[0].id]++;
      count_bytes(addr, 8);
      writes[0].done++;
      if (writes[0].done == writes[0].beats) begin
        burst_t burst = writes.pop_front();
        burst.due = cycle + latency();
        responses.push_back(burst);
      end
    end

    if (read_shown && vif.rready === 1'b1) begin
      burst_t burst = reads[read_current];
      // Cycles from the taken request to the first beat, for the miss target
      if (burst.id == REFILL_ID && burst.done == 0 && cycle - burst.taken > refill_latency_max)
        refill_latency_max = cycle - burst.taken;
      beats_by_id[burst.id]++;
      count_bytes(burst.addr + 32'(8 * burst.done), 8);
      reads[read_current].done++;
      read_shown = 0;
      if (reads[read_current].done == burst.beats) begin
        if (burst.id == REFILL_ID) refill_outstanding--;
        reads.delete(read_current);
        read_current = -1;
      end
    end
    if (response_current >= 0 && vif.bready === 1'b1) begin
      responses.delete(response_current);
      response_current = -1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // AHB5 slave of build N
  // --------------------------------------------------------------------------
  task automatic run_ahb();
    forever begin
      @(negedge vif.clk);
      cycle++;
      if (ctl.rst_n !== 1'b1) begin
        clear();
        vif.idle();
        continue;
      end
      vif.hready = !phase_valid || phase_wait == 0;
      vif.hresp  = 1'b0;
      // An erroring code line answers each word with the two-cycle ERROR response
      if (phase_valid && phase_wait == 0 && phase_instr && error_line(phase_addr)) begin
        vif.hready  = phase_error == 1;
        vif.hresp   = 1'b1;
        phase_error = phase_error + 1;
      end
      if (phase_valid && phase_instr && refill_held(phase_addr)) vif.hready = 1'b0;
      if (phase_valid && !phase_write) begin
        logic [63:0] word = read64(phase_addr);
        vif.hrdata = phase_addr[2] ? word[63:32] : word[31:0];
      end
      #(SETTLE);
      if (!vif.hready) begin
        if (phase_wait > 0) phase_wait--;
        continue;
      end
      if (phase_valid) begin
        if (phase_write)
          write64(phase_addr, {vif.hwdata, vif.hwdata}, phase_addr[2] ? 8'hF0 : 8'h0F);
        count_bytes(phase_addr, 4);
      end
      // Cycles from the refill's address phase to its first data beat, wait
      // states included, for the miss target
      if (phase_valid && phase_instr && phase_addr[4:2] == 3'd0 &&
          cycle - refill_taken > refill_latency_max)
        refill_latency_max = cycle - refill_taken;
      if (phase_valid && phase_instr && (phase_addr[4:2] == 3'd7 || vif.hresp === 1'b1))
        refill_outstanding = 0;
      phase_valid = 0;
      phase_error = 0;
      if (vif.htrans === 2'b10 || vif.htrans === 2'b11) begin
        if (vif.hsize !== 3'd2)
          error($sformatf("transfer at %08h has size %0d", vif.haddr, vif.hsize));
        if (vif.haddr[1:0] != 0) error($sformatf("transfer at %08h is not aligned", vif.haddr));
        if (vif.haddr < SYSTEM_BASE)
          error($sformatf("transfer at %08h is inside the block window", vif.haddr));
        if (vif.hprot[0] === 1'b1 && vif.hprot[1] !== 1'b0)
          error($sformatf("transfer at %08h has HPROT %04b", vif.haddr, vif.hprot));
        if (vif.hprot[0] === 1'b0) begin
          if (vif.hwrite !== 1'b0 || vif.hburst !== 3'b101)
            error($sformatf("refill transfer at %08h is not an INCR8 read", vif.haddr));
          if (vif.htrans === 2'b10) begin
            if (vif.haddr[4:0] != 0) error($sformatf("refill at %08h is not aligned", vif.haddr));
            note_refill(vif.haddr, vif.hprot[1]);
            refill_taken = cycle;
          end
        end else if (vif.hburst !== 3'b001) begin
          error($sformatf("DMA transfer at %08h has HBURST %03b", vif.haddr, vif.hburst));
        end
        phase_valid = 1;
        phase_write = vif.hwrite;
        phase_addr  = vif.haddr;
        phase_instr = vif.hprot[0] === 1'b0;
        phase_wait  = chance(stall_percent) ? 1 + int'(next() % ahb_wait_max) : 0;
      end else if ($isunknown(vif.htrans)) begin
        error("HTRANS is unknown");
      end
    end
  endtask

  task automatic run(bit build_m);
    vif.idle();
    if (build_m) run_axi();
    else run_ahb();
  endtask
endclass

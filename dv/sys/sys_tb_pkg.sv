// ============================================================================
// sys_tb_pkg.sv : host bursts, reference model and AXI master for the bench
// ============================================================================
package sys_tb_pkg;

  // --------------------------------------------------------------------------
  // Encodings and map, as the interface specification gives them
  // --------------------------------------------------------------------------
  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;

  localparam bit [1:0] FIXED = 2'b00;
  localparam bit [1:0] INCR = 2'b01;
  localparam bit [1:0] WRAP = 2'b10;

  localparam int unsigned HOST_ITCM_BASE = 32'h0004_0000;
  localparam int unsigned HOST_ITCM_END = 32'h0005_0000;
  localparam int unsigned HOST_CTRL_BASE = 32'h000F_0000;

  typedef enum int {
    KIND_DTCM,
    KIND_ITCM,
    KIND_REG,
    KIND_UNMAPPED,
    KIND_ILLEGAL
  } kind_e;

  function automatic bit [7:0] dtcm_pattern(int unsigned addr);
    return 8'((addr * 13) ^ (addr >> 7) ^ 8'h5A);
  endfunction

  function automatic bit [7:0] itcm_pattern(int unsigned addr);
    return 8'((addr * 29) ^ (addr >> 5) ^ 8'hC3);
  endfunction

  function automatic bit [31:0] reg_reset_value(bit [3:0] page, int index);
    return {page, 20'h0_0A5A, 8'(index)};
  endfunction

  // --------------------------------------------------------------------------
  // One AXI burst
  // --------------------------------------------------------------------------
  class axi_burst;
    kind_e            kind;
    rand bit          we;
    rand bit   [31:0] addr;
    rand bit   [ 7:0] len;
    rand bit   [ 2:0] size;
    rand bit   [ 1:0] burst;
    rand bit   [ 3:0] id;
    rand bit          long_burst;
    bit        [31:0] data       [$];
    bit        [ 3:0] strb       [$];
    bit               read_area;

    // Denied windows that a share of the bursts aim at
    static bit [31:0] hot_first  [2];
    static bit        hot_enable;

    constraint c_length {
      long_burst dist {
        1'b1 := 1,
        1'b0 := 9
      };
    }

    constraint c_shape {
      if (kind == KIND_ILLEGAL) {
        burst inside {FIXED, INCR, WRAP, 2'b11};
      } else {
        burst dist {
          INCR  := 6,
          WRAP  := 3,
          FIXED := 2
        };
      }
      if (kind == KIND_REG) {
        size dist {
          3'd2 := 8,
          3'd1 := 1,
          3'd0 := 1
        };
      } else
      if (kind != KIND_ILLEGAL) {size <= 3'd2;}
      if (kind != KIND_ILLEGAL && burst == WRAP) {len inside {8'd1, 8'd3, 8'd7, 8'd15};}
      if (kind != KIND_ILLEGAL && burst == FIXED) {len <= 8'd15;}
      if (kind != KIND_ILLEGAL && burst == INCR && !long_burst) {len <= 8'd15;}
      if (kind == KIND_REG) {len <= 8'd3;}
    }

    // Target of the burst, picked before randomize() so the shape constraints see it
    function void pick_kind(bit reads_only);
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < 50) kind = KIND_DTCM;
      else if (roll < 75) kind = KIND_ITCM;
      else if (roll < 88) kind = reads_only ? KIND_DTCM : KIND_REG;
      else if (roll < 94) kind = KIND_UNMAPPED;
      else kind = KIND_ILLEGAL;
    endfunction

    function void post_randomize();
      bit [31:0] base;
      int unsigned bytes;
      case (kind)
        KIND_DTCM:
        base = read_area ? 32'h0001_0000 + $urandom_range(32'hFFFF) : $urandom_range(32'h7FFF);
        KIND_ITCM:
        base = read_area ? 32'h0004_8000 + $urandom_range(32'h7FFF) :
            32'h0004_0000 + $urandom_range(32'h3FFF);
        KIND_REG: begin
          case ($urandom_range(
              4
          ))
            0, 1:    base = 32'h000F_3000;
            2:       base = 32'h000F_4000;
            3:       base = 32'h000F_5000;
            default: base = ($urandom_range(1) != 0) ? 32'h000F_6000 : 32'h000F_8000;
          endcase
          base = base + 4 * $urandom_range(17);
        end
        KIND_UNMAPPED: begin
          case ($urandom_range(
              3
          ))
            0:       base = 32'h0002_0000 + $urandom_range(32'h1_FFFF);
            1:       base = 32'h0005_0000 + $urandom_range(32'h9_FFFF);
            2:       base = 32'h000F_2000 + $urandom_range(32'hFFF);
            default: base = 32'h000F_9000 + $urandom_range(32'h5FFF);
          endcase
        end
        default: base = $urandom_range(32'h7FFF);
      endcase
      if (hot_enable && !read_area && $urandom_range(2) == 0) begin
        if (kind == KIND_DTCM) base = hot_first[0] - 32 + $urandom_range(64);
        if (kind == KIND_ITCM) base = hot_first[1] - 32 + $urandom_range(64);
      end
      if (kind == KIND_ILLEGAL) begin
        case ($urandom_range(
            3
        ))
          0: begin
            burst = WRAP;
            len   = 8'd2;
            size  = 3'd2;
          end
          1: size = 3'd3;
          2: burst = 2'b11;
          default: begin
            burst = FIXED;
            len   = 8'd16 + 8'($urandom_range(20));
            size  = 3'd2;
          end
        endcase
      end
      if (burst == WRAP && kind != KIND_ILLEGAL) begin
        base = base & ~((32'h1 << size) - 1);
      end
      // Keep INCR bursts inside one 4 KiB page, as AXI4 requires
      bytes = (int'(len) + 1) << (size > 2 ? 2 : size);
      if (burst == INCR && ((base & 32'hFFF) + bytes > 32'h1000)) begin
        base = (base & ~32'hFFF) + 32'h1000 - bytes;
        base = base & ~((32'h1 << (size > 2 ? 2 : size)) - 1);
      end
      // The host ignores address bits 31:20
      if ($urandom_range(7) == 0) begin
        base[31:20] = 12'($urandom);
      end
      addr = base;
      data.delete();
      strb.delete();
      for (int n = 0; n <= int'(len); n++) begin
        data.push_back($urandom);
        case ($urandom_range(
            9
        ))
          0:       strb.push_back(4'($urandom));
          1:       strb.push_back(4'h0);
          default: strb.push_back(4'hF);
        endcase
      end
    endfunction

    function string describe();
      return $sformatf(
          "%s %s addr=%08h len=%0d size=%0d burst=%0d id=%0d",
          kind.name(),
          we ? "W" : "R",
          addr,
          len,
          size,
          burst,
          id
      );
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Reference model of what the host sees
  // --------------------------------------------------------------------------
  class sys_ref;
    bit          [ 7:0] written[int unsigned];
    bit          [31:0] loop_regs             [16];
    bit          [31:0] mpu_regs              [16];
    bit          [31:0] deny_first            [ 2];
    bit          [31:0] deny_last             [ 2];
    bit                 deny_enable;
    bit                 mpu_reg_volatile;
    int unsigned        dtcm_end;

    function new(int unsigned dtcm_bytes);
      dtcm_end = dtcm_bytes;
      for (int r = 0; r < 16; r++) begin
        loop_regs[r] = reg_reset_value(4'h3, r);
        mpu_regs[r]  = reg_reset_value(4'h4, r);
      end
      deny_enable      = 1'b0;
      mpu_reg_volatile = 1'b0;
    endfunction

    function bit [7:0] mem_byte(int unsigned addr);
      if (written.exists(addr)) begin
        return written[addr];
      end
      return (addr < HOST_ITCM_BASE) ? dtcm_pattern(addr) : itcm_pattern(addr);
    endfunction

    // Beat address and byte lanes from the AXI4 burst equations
    function void beat_lanes(axi_burst b, int n, output int unsigned beat_addr, output int lower,
                             output int upper);
      int unsigned start;
      int unsigned number_bytes;
      int unsigned aligned;
      int unsigned total;
      int unsigned boundary;
      int unsigned address_n;
      start        = b.addr & 32'hF_FFFF;
      number_bytes = 1 << ((b.size > 2) ? 2 : b.size);
      aligned      = (start / number_bytes) * number_bytes;
      total        = number_bytes * (int'(b.len) + 1);
      if (b.burst == FIXED || n == 0) begin
        address_n = start;
      end else begin
        address_n = aligned + n * number_bytes;
        if (b.burst == WRAP) begin
          boundary = (start / total) * total;
          if (address_n >= boundary + total) begin
            address_n = address_n - total;
          end
        end
      end
      address_n = address_n & 32'hF_FFFF;
      beat_addr = address_n;
      lower = address_n - (address_n / 4) * 4;
      upper     = ((address_n / number_bytes) * number_bytes) + (number_bytes - 1) -
          (address_n / 4) * 4;
    endfunction

    function bit illegal(axi_burst b);
      if (b.size > 2 || b.burst == 2'b11) return 1'b1;
      if (b.burst == WRAP && !(b.len inside {1, 3, 7, 15})) return 1'b1;
      if (b.burst == WRAP && (b.addr % (1 << b.size)) != 0) return 1'b1;
      if (b.burst == FIXED && b.len > 15) return 1'b1;
      return 1'b0;
    endfunction

    function bit denied(int unsigned first, int unsigned last);
      for (int w = 0; w < 2; w++) begin
        if (deny_enable && first <= deny_last[w] && last >= deny_first[w]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Expected response of one beat, and the register it reaches
    function bit [1:0] beat_resp(axi_burst b, int unsigned beat_addr, bit [3:0] bytes);
      int unsigned word;
      int unsigned page;
      int unsigned offset;
      int first;
      int last;
      if (illegal(b)) return SLVERR;
      if (b.we && bytes == 0) return OKAY;
      first = -1;
      last  = -1;
      for (int lane = 0; lane < 4; lane++) begin
        if (bytes[lane]) begin
          if (first < 0) first = lane;
          last = lane;
        end
      end
      word = beat_addr & ~32'h3;
      if (word < dtcm_end || (word >= HOST_ITCM_BASE && word < HOST_ITCM_END)) begin
        return denied(word + first, word + last) ? SLVERR : OKAY;
      end
      if (word < HOST_CTRL_BASE) return DECERR;
      page   = (word >> 12) & 15;
      offset = word & 32'hFFF;
      if (!(page inside {0, 1, 3, 4, 5, 6, 8})) return DECERR;
      if (b.we && bytes != 4'hF) return SLVERR;
      if (page inside {6, 8}) return SLVERR;
      if (!(page inside {3, 4, 5})) return SLVERR;
      if (offset >= 32'h40) return SLVERR;
      if (b.we && offset == 32'h3C) return SLVERR;
      return OKAY;
    endfunction

    function bit [31:0] reg_value(int unsigned word);
      int unsigned page;
      page = (word >> 12) & 15;
      return (page == 3) ? loop_regs[(word>>2)&15] : mpu_regs[(word>>2)&15];
    endfunction

    // Apply a write burst, return the expected response
    function bit [1:0] write(axi_burst b);
      bit [1:0] worst;
      worst = OKAY;
      for (int n = 0; n <= int'(b.len); n++) begin
        int unsigned beat_addr;
        int lower;
        int upper;
        bit [3:0] bytes;
        bit [1:0] resp;
        int unsigned word;
        beat_lanes(b, n, beat_addr, lower, upper);
        bytes = '0;
        for (int lane = lower; lane <= upper; lane++) bytes[lane] = b.strb[n][lane];
        resp = beat_resp(b, beat_addr, bytes);
        word = beat_addr & ~32'h3;
        if (resp == OKAY && bytes != 0) begin
          if (word >= HOST_CTRL_BASE) begin
            if (((word >> 12) & 15) == 3) loop_regs[(word>>2)&15] = b.data[n];
            else mpu_regs[(word>>2)&15] = b.data[n];
          end else begin
            for (int lane = 0; lane < 4; lane++) begin
              if (bytes[lane]) written[word+lane] = b.data[n][8*lane+:8];
            end
          end
        end
        if (resp == DECERR || worst == DECERR) worst = DECERR;
        else if (resp == SLVERR) worst = SLVERR;
      end
      return worst;
    endfunction

    // Expected read beats, with the lanes that must match
    function void read(axi_burst b, output bit [31:0] data[$], output bit [3:0] mask[$],
                       output bit [1:0] resp[$]);
      data.delete();
      mask.delete();
      resp.delete();
      for (int n = 0; n <= int'(b.len); n++) begin
        int unsigned beat_addr;
        int lower;
        int upper;
        bit [3:0] bytes;
        bit [1:0] beat;
        bit [31:0] value;
        int unsigned word;
        beat_lanes(b, n, beat_addr, lower, upper);
        bytes = '0;
        for (int lane = lower; lane <= upper; lane++) bytes[lane] = 1'b1;
        beat  = beat_resp(b, beat_addr, bytes);
        word  = beat_addr & ~32'h3;
        value = '0;
        if (beat == OKAY) begin
          if (word >= HOST_CTRL_BASE) begin
            value = reg_value(word);
            // Register 14 of the MPU stand-in is written by the core in some tests
            if (mpu_reg_volatile && ((word >> 12) & 15) inside {4, 5} && ((word >> 2) & 15) == 14)
              bytes = 4'h0;
          end else begin
            for (int lane = 0; lane < 4; lane++) value[8*lane+:8] = mem_byte(word + lane);
          end
        end else begin
          bytes = 4'hF;
        end
        data.push_back(value);
        mask.push_back(bytes);
        resp.push_back(beat);
      end
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // AXI master with random backpressure
  // --------------------------------------------------------------------------
  typedef struct {
    bit [3:0]  id;
    bit [31:0] data;
    bit [1:0]  resp;
    bit        last;
  } r_beat_t;

  class axi_master;
    virtual sys_axi_if  vif;
    semaphore           aw_lock;
    semaphore           ar_lock;
    mailbox #(r_beat_t) read_queue    [$];
    int unsigned        stall_percent;
    int unsigned        stray_beats;

    function new(virtual sys_axi_if vif);
      this.vif      = vif;
      aw_lock       = new(1);
      ar_lock       = new(1);
      stall_percent = 30;
      stray_beats   = 0;
    endfunction

    function bit stall();
      return $urandom_range(99) < stall_percent;
    endfunction

    task idle();
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.bready  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.rready  <= 1'b0;
      vif.awid    <= '0;
      vif.awaddr  <= '0;
      vif.awlen   <= '0;
      vif.awsize  <= '0;
      vif.awburst <= '0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.wlast   <= 1'b0;
      vif.arid    <= '0;
      vif.araddr  <= '0;
      vif.arlen   <= '0;
      vif.arsize  <= '0;
      vif.arburst <= '0;
      read_queue.delete();
    endtask

    task send_aw(axi_burst b);
      while (stall()) @(posedge vif.clk);
      vif.awvalid <= 1'b1;
      vif.awid    <= b.id;
      vif.awaddr  <= b.addr;
      vif.awlen   <= b.len;
      vif.awsize  <= b.size;
      vif.awburst <= b.burst;
      forever begin
        @(posedge vif.clk);
        if (vif.awready) break;
      end
      vif.awvalid <= 1'b0;
    endtask

    task send_w(axi_burst b);
      for (int n = 0; n <= int'(b.len); n++) begin
        while (stall()) @(posedge vif.clk);
        vif.wvalid <= 1'b1;
        vif.wdata  <= b.data[n];
        vif.wstrb  <= b.strb[n];
        vif.wlast  <= (n == int'(b.len));
        forever begin
          @(posedge vif.clk);
          if (vif.wready) break;
        end
        vif.wvalid <= 1'b0;
      end
    endtask

    task write(axi_burst b, output bit [1:0] resp, output bit [3:0] id);
      aw_lock.get();
      @(posedge vif.clk);
      fork
        send_aw(b);
        send_w(b);
      join
      forever begin
        vif.bready <= !stall();
        @(posedge vif.clk);
        if (vif.bvalid && vif.bready) break;
      end
      resp = vif.bresp;
      id   = vif.bid;
      vif.bready <= 1'b0;
      aw_lock.put();
    endtask

    task read(axi_burst b, output r_beat_t beats[$]);
      mailbox #(r_beat_t) mine;
      r_beat_t beat;
      mine = new();
      ar_lock.get();
      @(posedge vif.clk);
      while (stall()) @(posedge vif.clk);
      read_queue.push_back(mine);
      vif.arvalid <= 1'b1;
      vif.arid    <= b.id;
      vif.araddr  <= b.addr;
      vif.arlen   <= b.len;
      vif.arsize  <= b.size;
      vif.arburst <= b.burst;
      forever begin
        @(posedge vif.clk);
        if (vif.arready) break;
      end
      vif.arvalid <= 1'b0;
      ar_lock.put();
      beats.delete();
      for (int n = 0; n <= int'(b.len); n++) begin
        mine.get(beat);
        beats.push_back(beat);
      end
    endtask

    // R channel, beats go to the bursts in address order
    task collect_r();
      r_beat_t beat;
      forever begin
        @(posedge vif.clk);
        if (vif.rvalid && vif.rready) begin
          beat.id   = vif.rid;
          beat.data = vif.rdata;
          beat.resp = vif.rresp;
          beat.last = vif.rlast;
          if (read_queue.size() == 0) begin
            stray_beats++;
          end else begin
            read_queue[0].put(beat);
            if (beat.last) void'(read_queue.pop_front());
          end
        end
        vif.rready <= !stall();
      end
    endtask
  endclass

endpackage

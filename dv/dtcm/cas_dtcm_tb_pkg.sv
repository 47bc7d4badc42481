// ============================================================================
// cas_dtcm_tb_pkg.sv : DTCM testbench classes
// ============================================================================
package cas_dtcm_tb_pkg;
  import cas_pkg::*;
  import cas_ecc_ref_pkg::*;


  // --------------------------------------------------------------------------
  // Specification figures
  // --------------------------------------------------------------------------
  localparam int BOUND_MIN = 7;
  localparam int URGENT_LEAD = 6;
  localparam int HALF_BYTES = 4;
  localparam int DRAIN_LIMIT = 200;
  localparam int STALL_LIMIT = 1000;
  localparam int SAMPLE_DELAY = 4;

  typedef enum int {
    KIND_READ,
    KIND_WRITE_FULL,
    KIND_WRITE_PARTIAL,
    KIND_READ_WRITE
  } kind_e;

  // --------------------------------------------------------------------------
  // Random source
  // --------------------------------------------------------------------------
  // A private xorshift keeps each requester's stream fixed for a seed whatever
  // the simulator does with its own generator.
  class dtcm_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 1;
      void'(next());
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function logic [63:0] word();
      return {next(), next()};
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Traffic profile
  // --------------------------------------------------------------------------
  class dtcm_profile;
    int unsigned idle_percent       = 30;
    int unsigned bank_base          = 0;
    int unsigned bank_span          = DTCM_BANKS;
    int unsigned max_banks          = 3;
    int unsigned row_span           = 4;
    int unsigned far_row_percent    = 10;
    int unsigned kind_weight    [4] = '{4, 3, 2, 2};
  endclass

  // --------------------------------------------------------------------------
  // Request
  // --------------------------------------------------------------------------
  class dtcm_request #(
      int ROW_W = DTCM_ROW_W_M
  );
    int                                 id;
    longint                             start_cycle;
    kind_e                              kind;
    logic   [DTCM_BANKS-1:0]            bank_sel;
    logic   [DTCM_BANKS-1:0][ROW_W-1:0] row;
    logic   [DTCM_BANKS-1:0][      1:0] rd;
    logic   [DTCM_BANKS-1:0][      7:0] be;
    logic   [DTCM_BANKS-1:0][     63:0] wdata;

    function bit is_rmw(int bank);
      bit partial = 1'b0;
      for (int h = 0; h < 2; h++) begin
        logic [3:0] half = be[bank][h*HALF_BYTES+:HALF_BYTES];
        if (half != 4'h0 && half != 4'hF) partial = 1'b1;
      end
      return be[bank] != '0 && (rd[bank] != '0 || partial);
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Reference memory
  // --------------------------------------------------------------------------
  // Each half is kept as its code word. The bank's write-backs are not
  // followed, because they change no data that a requester sees.
  typedef struct {
    logic [63:0]     data;
    logic [7:0]      known;
    logic [1:0]      corrected;
    logic [1:0]      uncorrectable;
    logic [1:0][6:0] syndrome;
  } bank_result_t;

  class dtcm_model;
    logic [1:0][38:0] code [longint];
    logic [ 7:0]      known[longint];

    function longint key(int bank, int row);
      return longint'(bank) * 65536 + longint'(row);
    endfunction

    function bank_result_t access(int bank, int row, logic [1:0] rd, logic [7:0] be,
                                  logic [63:0] wdata, bit check, logic [38:0] flip);
      longint           k = key(bank, row);
      logic [1:0][38:0] word = code.exists(k) ? code[k] : '0;
      logic [7:0]       mask = known.exists(k) ? known[k] : '0;
      logic [1:0]       full;
      logic [1:0]       partial;
      logic [1:0]       read;
      bit               merge;
      bank_result_t     result;

      for (int h = 0; h < 2; h++) begin
        full[h]    = &be[h*4+:4];
        partial[h] = |be[h*4+:4] && !full[h];
      end
      merge = |be && (|rd || |partial);
      read  = merge ? (rd | partial) : (|be ? 2'b00 : rd);

      result.known = mask;
      for (int h = 0; h < 2; h++) begin
        logic         [31:0] value;
        half_status_e        status;
        status = ecc_decode(word[h], value, result.syndrome[h]);
        if (!check) begin
          value  = word[h][31:0];
          status = HALF_CLEAN;
        end
        if (!read[h]) status = HALF_CLEAN;
        result.corrected[h]       = status == HALF_CORRECTED;
        result.uncorrectable[h]   = status == HALF_UNCORRECTABLE;
        result.data[h*32+:32]     = value;

        // An uncorrectable half that keeps old bytes is not written
        if (|be[h*4+:4] && !(partial[h] && result.uncorrectable[h])) begin
          for (int b = 0; b < 4; b++) begin
            if (be[h*4+b]) value[b*8+:8] = wdata[(h*4+b)*8+:8];
          end
          word[h] = ecc_encode(value) ^ flip;
          mask[h*4+:4] |= be[h*4+:4];
        end
      end
      code[k]  = word;
      known[k] = mask;
      return result;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Requester driver
  // --------------------------------------------------------------------------
  class dtcm_driver #(
      int ROW_W = DTCM_ROW_W_M
  );
    typedef dtcm_request#(ROW_W) request_t;

    virtual cas_dtcm_if #(.ROW_W(ROW_W)) vif;
    int                                  index;
    dtcm_rng                             rng;
    dtcm_profile                         profile;
    request_t                            pending;
    bit                                  enable;
    int                                  next_id;

    function new(int index, virtual cas_dtcm_if #(.ROW_W(ROW_W)) vif, int unsigned seed);
      this.index = index;
      this.vif   = vif;
      rng        = new(seed * 4 + index + 1);
      profile    = new();
      enable     = 1'b0;
      next_id    = 0;
    endfunction

    function kind_e pick_kind();
      int unsigned total = 0;
      int unsigned pick;
      foreach (profile.kind_weight[k]) total += profile.kind_weight[k];
      pick = rng.below(total);
      foreach (profile.kind_weight[k]) begin
        if (pick < profile.kind_weight[k]) return kind_e'(k);
        pick -= profile.kind_weight[k];
      end
      return KIND_READ;
    endfunction

    function logic [7:0] full_halves();
      case (rng.below(
          3
      ))
        0: return 8'h0F;
        1: return 8'hF0;
        default: return 8'hFF;
      endcase
    endfunction

    function logic [7:0] partial_halves();
      logic [7:0] be;
      do begin
        be = 8'(rng.next());
      end while (be == 8'h00 || (be[3:0] inside {4'h0, 4'hF} && be[7:4] inside {4'h0, 4'hF}));
      return be;
    endfunction

    function request_t make(longint cycle);
      request_t    request = new();
      int unsigned banks = 1 + rng.below(profile.max_banks);
      int unsigned first = profile.bank_base + rng.below(profile.bank_span);
      int unsigned base_row;
      int          partial_bank;

      if (rng.chance(profile.far_row_percent)) base_row = rng.below(1 << ROW_W);
      else base_row = rng.below(profile.row_span);

      request.id          = next_id++;
      request.start_cycle = cycle;
      request.kind        = pick_kind();
      request.bank_sel    = '0;
      request.rd          = '0;
      request.be          = '0;
      partial_bank        = int'(rng.below(banks));

      for (int unsigned k = 0; k < banks; k++) begin
        int unsigned bank = (first + k) % DTCM_BANKS;
        int unsigned bank_row = base_row + ((first % DTCM_BANKS) + k >= DTCM_BANKS ? 1 : 0);
        request.bank_sel[bank] = 1'b1;
        request.row[bank]      = ROW_W'(bank_row);
        request.wdata[bank]    = rng.word();
        case (request.kind)
          KIND_READ:       request.rd[bank] = 2'(1 + rng.below(3));
          KIND_WRITE_FULL: request.be[bank] = full_halves();
          KIND_WRITE_PARTIAL: begin
            request.be[bank] = (k == partial_bank) ?
                partial_halves() : (rng.chance(50) ? full_halves() : partial_halves());
          end
          default: begin
            request.rd[bank] = 2'(1 + rng.below(3));
            request.be[bank] = rng.chance(50) ? full_halves() : partial_halves();
          end
        endcase
      end
      return request;
    endfunction

    // Fields of banks outside the request carry noise on purpose.
    function void drive(longint cycle);
      if (pending == null && enable && !rng.chance(profile.idle_percent)) begin
        pending = make(cycle);
      end

      for (int b = 0; b < DTCM_BANKS; b++) begin
        if (pending != null && pending.bank_sel[b]) begin
          vif.row[b]   = pending.row[b];
          vif.rd[b]    = pending.rd[b];
          vif.be[b]    = pending.be[b];
          vif.wdata[b] = pending.wdata[b];
        end else begin
          vif.row[b]   = ROW_W'(rng.next());
          vif.rd[b]    = 2'(rng.next());
          vif.be[b]    = 8'(rng.next());
          vif.wdata[b] = rng.word();
        end
      end
      vif.req      = pending != null;
      vif.bank_sel = (pending != null) ? pending.bank_sel : DTCM_BANKS'(rng.next());
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Environment and scoreboard
  // --------------------------------------------------------------------------
  class dtcm_env #(
      int ROW_W = DTCM_ROW_W_M
  );
    typedef dtcm_driver#(ROW_W) driver_t;
    typedef dtcm_request#(ROW_W) request_t;

    virtual cas_dtcm_tb_ctl_if                        ctl;
    driver_t                                          driver             [NUM_REQ];
    dtcm_model                                        model;
    dtcm_rng                                          rng;

    int unsigned                                      seed;
    longint                                           cycle;
    longint                                           last_grant_cycle;
    int                                               errors;
    string                                            first_error;

    // Expectations for the next cycle
    bit                                               expect_rvalid      [NUM_REQ];
    logic                      [DTCM_BANKS-1:0][ 1:0] expect_halves      [NUM_REQ];
    logic                      [DTCM_BANKS-1:0][ 1:0] expect_rerr        [NUM_REQ];
    logic                      [DTCM_BANKS-1:0][63:0] expect_data        [NUM_REQ];
    logic                      [DTCM_BANKS-1:0][ 7:0] expect_known       [NUM_REQ];
    logic                      [DTCM_BANKS-1:0]       busy_next;
    logic                      [DTCM_BANKS-1:0]       busy;

    // Statistics
    longint                                           grants             [NUM_REQ];
    int                                               max_wait           [NUM_REQ];
    int                                               last_id            [NUM_REQ];
    longint                                           reads_checked;
    longint                                           rmw_grants;
    longint                                           multi_grant_cycles;
    longint                                           urgent_cycles;

    // Error correction state of the model
    bit                                               check;
    bit                                               inject_armed;
    int                                               inject_req;
    logic                      [38:0]                 inject_mask;
    longint                                           injections;
    longint                                           corrected_reads;
    longint                                           uncorrectable_reads;
    bit                                               logged;
    bit                                               logged_kind;
    logic                      [31:0]                 logged_addr;
    logic                      [ 6:0]                 logged_syndrome;
    int                                               logged_req;

    // Register access driven in the next cycle
    bit                                               rb_pending;
    bit                                               rb_we;
    logic                      [11:0]                 rb_offset;
    logic                      [31:0]                 rb_wdata;
    bit                                               rb_host;
    logic                      [31:0]                 rb_rdata;
    bit                                               rb_err;

    covergroup grant_cg with function sample (int kind, int banks, bit urgent_grant);
      coverpoint kind {bins read = {0}; bins full = {1}; bins partial = {2}; bins read_write = {3};}
      coverpoint banks {bins one = {1}; bins two = {2}; bins three = {3};}
      coverpoint urgent_grant;
      kind_by_banks : cross kind, banks;
    endgroup

    function new(virtual cas_dtcm_tb_ctl_if ctl, int unsigned seed);
      this.ctl         = ctl;
      this.seed        = seed;
      model            = new();
      rng              = new(seed ^ 32'h5A5A_0F0F);
      grant_cg         = new();
      cycle            = 0;
      last_grant_cycle = 0;
      errors           = 0;
      busy             = '0;
      busy_next        = '0;
      check            = 1'b0;
      inject_armed     = 1'b0;
      rb_pending       = 1'b0;
      ecc_clear_log();
      foreach (grants[r]) begin
        grants[r]        = 0;
        max_wait[r]      = 0;
        last_id[r]       = -1;
        expect_rvalid[r] = 1'b0;
        expect_rerr[r]   = '0;
      end
    endfunction

    function void ecc_clear_log();
      logged              = 1'b0;
      corrected_reads     = 0;
      uncorrectable_reads = 0;
    endfunction

    function void attach(int r, virtual cas_dtcm_if #(.ROW_W(ROW_W)) vif);
      driver[r] = new(r, vif, seed);
    endfunction

    function void fail(string message);
      errors++;
      if (errors == 1) first_error = message;
      if (errors <= 20) $display("[%0t] ERROR cycle %0d: %s", $time, cycle, message);
    endfunction

    function logic [DTCM_BANKS-1:0] write_banks(request_t request);
      for (int b = 0; b < DTCM_BANKS; b++) write_banks[b] = request.be[b] != '0;
    endfunction

    function int bound_of(int r);
      int bound = int'(ctl.cfg.bound[r]);
      return (bound < BOUND_MIN) ? BOUND_MIN : bound;
    endfunction

    function int wait_of(int r);
      return (driver[r].pending == null) ? 0 : int'(cycle - driver[r].pending.start_cycle);
    endfunction

    // ------------------------------------------------------------------------
    // One clock cycle
    // ------------------------------------------------------------------------
    task step();
      @(negedge ctl.clk);
      foreach (driver[r]) driver[r].drive(cycle);
      ctl.rb_req    = rb_pending;
      ctl.rb_we     = rb_we;
      ctl.rb_offset = rb_offset;
      ctl.rb_wdata  = rb_wdata;
      ctl.rb_host   = rb_host;
      #(SAMPLE_DELAY);
      sample ();
      cycle++;
    endtask

    // The register takes the write at the end of the cycle, after the grants
    // of that cycle.
    task reg_access(bit we, logic [11:0] offset, logic [31:0] wdata, bit host = 1'b1);
      rb_pending = 1'b1;
      rb_we      = we;
      rb_offset  = offset;
      rb_wdata   = wdata;
      rb_host    = host;
      step();
      rb_pending = 1'b0;
    endtask

    task reg_write(logic [11:0] offset, logic [31:0] wdata);
      reg_access(1'b1, offset, wdata);
      if (rb_err) fail($sformatf("register write %h refused", offset));
    endtask

    task reg_expect(logic [11:0] offset, logic [31:0] expected, string what);
      reg_access(1'b0, offset, '0);
      if (rb_err || rb_rdata !== expected)
        fail($sformatf("%s: read %h (err %b), expected %h", what, rb_rdata, rb_err, expected));
    endtask

    function void apply_register();
      if (!rb_pending) return;
      rb_err   = ctl.rb_err;
      rb_rdata = ctl.rb_rdata;
      if (!rb_we || rb_err) return;
      case (rb_offset)
        SYS_ECC_CTRL: check = rb_wdata[0];
        SYS_ECC_INJ_DATA: inject_mask[31:0] = rb_wdata;
        SYS_ECC_INJ_CTRL: begin
          inject_mask[38:32] = rb_wdata[6:0];
          inject_req         = int'(rb_wdata[9:8]);
          inject_armed       = rb_wdata[16];
        end
        default: ;
      endcase
    endfunction

    function void sample ();
      logic [DTCM_BANKS-1:0] taken = '0;
      bit                    urgent_model    [NUM_REQ];
      int                    granted_now = 0;
      logic [38:0]           flip;
      bit                    cycle_event = 1'b0;
      bit                    cycle_kind = 1'b0;
      int                    cycle_index = 0;
      logic [31:0]           cycle_addr = '0;
      logic [6:0]            cycle_syndrome = '0;
      int                    cycle_req = 0;

      busy      = busy_next;
      busy_next = '0;

      // Read data of last cycle's grants
      foreach (driver[r]) begin
        bit rvalid = driver[r].vif.rvalid;
        if (rvalid !== expect_rvalid[r]) begin
          fail($sformatf("requester %0d rvalid %b, expected %b", r, rvalid, expect_rvalid[r]));
        end else if (rvalid) begin
          for (int b = 0; b < DTCM_BANKS; b++) begin
            if (expect_halves[r][b] != '0) begin
              logic [63:0] got = driver[r].vif.rdata[b];
              for (int k = 0; k < 8; k++) begin
                if (expect_halves[r][b][k/4] && expect_known[r][b][k] &&
                    got[k*8+:8] !== expect_data[r][b][k*8+:8]) begin
                  fail($sformatf(
                       "requester %0d bank %0d read %h, expected %h (known %b)",
                       r,
                       b,
                       got,
                       expect_data[r][b],
                       expect_known[r][b]
                       ));
                  break;
                end
              end
              reads_checked++;
            end
          end
        end
        expect_rvalid[r] = 1'b0;
        if (driver[r].vif.rerr !== expect_rerr[r]) begin
          fail($sformatf("requester %0d rerr %b, expected %b", r, driver[r].vif.rerr,
                         expect_rerr[r]));
        end
        expect_rerr[r] = '0;
      end

      // Urgency from the specification rule
      foreach (driver[r]) begin
        urgent_model[r] = driver[r].pending != null && !ctl.rst &&
            wait_of(r) >= bound_of(r) - URGENT_LEAD;
        if (ctl.urgent[r] !== urgent_model[r]) begin
          fail($sformatf(
               "requester %0d urgent %b, expected %b (wait %0d)",
               r,
               ctl.urgent[r],
               urgent_model[r],
               wait_of(
                   r
               )
               ));
        end
        if (urgent_model[r]) urgent_cycles++;
        if (driver[r].pending != null && !ctl.rst && ctl.wait_cycles[r] != 8'(wait_of(r))) begin
          fail($sformatf(
               "requester %0d wait_cycles %0d, expected %0d", r, ctl.wait_cycles[r], wait_of(r)));
        end
      end

      // Grants
      foreach (driver[r]) begin
        if (driver[r].vif.gnt !== 1'b1) continue;
        if (ctl.rst) begin
          fail($sformatf("requester %0d granted in reset", r));
          continue;
        end
        if (driver[r].pending == null) begin
          fail($sformatf("requester %0d granted without a request", r));
          continue;
        end
        begin
          request_t request = driver[r].pending;
          int       waited = wait_of(r);

          if (waited > bound_of(r)) begin
            fail($sformatf("requester %0d waited %0d cycles, bound %0d", r, waited, bound_of(r)));
          end
          if (waited > max_wait[r]) max_wait[r] = waited;
          if (request.id != last_id[r] + 1) begin
            fail($sformatf("requester %0d granted request %0d after %0d", r, request.id, last_id[r]
                 ));
          end
          last_id[r] = request.id;

          if (|(request.bank_sel & busy)) begin
            fail($sformatf("requester %0d granted busy banks %b", r, request.bank_sel & busy));
          end
          if (|(request.bank_sel & taken)) begin
            fail($sformatf(
                 "requester %0d shares banks %b with another grant", r, request.bank_sel & taken));
          end
          foreach (driver[i]) begin
            if (i != r && urgent_model[i] && !urgent_model[r] && driver[i].pending != null &&
                |(driver[i].pending.bank_sel & request.bank_sel)) begin
              fail($sformatf("requester %0d took a bank held by urgent requester %0d", r, i));
            end
          end
          taken |= request.bank_sel;

          flip = '0;
          if (inject_armed && inject_req == r && |(request.bank_sel & write_banks(request))) begin
            flip         = inject_mask;
            inject_armed = 1'b0;
            injections++;
          end
          expect_rvalid[r] = 1'b0;
          for (int b = 0; b < DTCM_BANKS; b++) begin
            bank_result_t result;
            expect_halves[r][b] = '0;
            if (!request.bank_sel[b]) continue;
            result = model.access(b, int'(request.row[b]), request.rd[b], request.be[b],
                                  request.wdata[b], check, flip);
            expect_halves[r][b] = request.rd[b];
            expect_rvalid[r] |= request.rd[b] != '0;
            expect_data[r][b] = result.data;
            expect_known[r][b] = result.known;
            expect_rerr[r][b] = result.uncorrectable;
            for (int h = 0; h < 2; h++) begin
              if (result.corrected[h] || result.uncorrectable[h]) begin
                int index = b * 2 + h;
                if (result.corrected[h]) corrected_reads++;
                if (result.uncorrectable[h]) uncorrectable_reads++;
                if (!cycle_event || (result.uncorrectable[h] && !cycle_kind) ||
                    (result.uncorrectable[h] == cycle_kind && index < cycle_index)) begin
                  cycle_event    = 1'b1;
                  cycle_kind     = result.uncorrectable[h];
                  cycle_index    = index;
                  cycle_addr     = 32'({request.row[b], 3'(b), 1'(h), 2'b00});
                  cycle_syndrome = result.syndrome[h];
                  cycle_req      = r;
                end
              end
            end
            if (request.is_rmw(b)) begin
              busy_next[b] = 1'b1;
              rmw_grants++;
            end
          end

          grant_cg.sample(int'(request.kind), $countones(request.bank_sel), urgent_model[r]);
          grants[r]++;
          granted_now++;
          driver[r].pending = null;
          last_grant_cycle  = cycle;
        end
      end
      if (granted_now > 1) multi_grant_cycles++;

      // The first uncorrectable error since the log was cleared wins over a
      // corrected one
      if (cycle_event && (!logged || (cycle_kind && !logged_kind))) begin
        logged          = 1'b1;
        logged_kind     = cycle_kind;
        logged_addr     = cycle_addr;
        logged_syndrome = cycle_syndrome;
        logged_req      = cycle_req;
      end
      apply_register();

      // Work conservation: a refused request must have met a busy, taken or held bank
      foreach (driver[r]) begin
        bit blocked;
        if (driver[r].pending == null || ctl.rst) continue;
        blocked = driver[r].vif.gnt === 1'b1 || |(driver[r].pending.bank_sel & (busy | taken));
        foreach (driver[i]) begin
          if (i != r && urgent_model[i] && driver[i].pending != null &&
              |(driver[i].pending.bank_sel & driver[r].pending.bank_sel)) begin
            blocked = 1'b1;
          end
        end
        if (!blocked) fail($sformatf("requester %0d refused with its banks free", r));
      end

      if (cycle - last_grant_cycle > longint'(STALL_LIMIT)) begin
        fail($sformatf("watchdog: no grant for %0d cycles", STALL_LIMIT));
        last_grant_cycle = cycle;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Phases
    // ------------------------------------------------------------------------
    task run(int cycles);
      foreach (driver[r]) driver[r].enable = 1'b1;
      repeat (cycles) step();
    endtask

    task drain();
      int left = DRAIN_LIMIT;
      foreach (driver[r]) driver[r].enable = 1'b0;
      while (left > 0) begin
        bit idle = 1'b1;
        foreach (driver[r]) if (driver[r].pending != null) idle = 1'b0;
        if (idle) break;
        step();
        left--;
      end
      foreach (driver[r]) begin
        if (driver[r].pending != null) begin
          fail($sformatf("requester %0d request %0d never granted", r, driver[r].pending.id));
        end
      end
      repeat (2) step();
    endtask

    // Requests still waiting when reset comes are withdrawn with it. Requests
    // raised during reset are held and start their wait when it ends.
    task reset(int cycles);
      @(negedge ctl.clk);
      ctl.rst      = 1'b1;
      check        = 1'b0;
      inject_armed = 1'b0;
      ecc_clear_log();
      foreach (driver[r]) begin
        if (driver[r].pending != null) last_id[r] = driver[r].pending.id;
        driver[r].pending = null;
      end
      foreach (driver[r]) driver[r].drive(cycle);
      #(SAMPLE_DELAY);
      sample ();
      cycle++;
      repeat (cycles - 1) step();
      @(negedge ctl.clk);
      ctl.rst = 1'b0;
      foreach (driver[r]) begin
        driver[r].drive(cycle);
        if (driver[r].pending != null) driver[r].pending.start_cycle = cycle;
      end
      #(SAMPLE_DELAY);
      sample ();
      cycle++;
    endtask

    // Whole writes of every bank word in the first rows, one request a row
    task fill(int rows);
      foreach (driver[r]) driver[r].enable = 1'b0;
      for (int row = 0; row < rows; row++) begin
        request_t request = new();
        request.id          = driver[REQ_LS0].next_id++;
        request.start_cycle = cycle;
        request.kind        = KIND_WRITE_FULL;
        request.bank_sel    = '1;
        request.rd          = '0;
        request.be          = '1;
        for (int b = 0; b < DTCM_BANKS; b++) begin
          request.row[b]   = ROW_W'(row);
          request.wdata[b] = rng.word();
        end
        driver[REQ_LS0].pending = request;
        while (driver[REQ_LS0].pending != null) step();
      end
    endtask

    // One request of one bank, stepped until granted
    task issue(int r, int bank, int row, logic [1:0] rd, logic [7:0] be, logic [63:0] wdata);
      request_t request = new();
      request.id            = driver[r].next_id++;
      request.start_cycle   = cycle;
      request.kind          = (be == '0) ? KIND_READ : KIND_WRITE_PARTIAL;
      request.bank_sel      = '0;
      request.bank_sel[bank] = 1'b1;
      request.rd            = '0;
      request.be            = '0;
      request.rd[bank]      = rd;
      request.be[bank]      = be;
      request.row[bank]     = ROW_W'(row);
      request.wdata[bank]   = wdata;
      driver[r].pending     = request;
      while (driver[r].pending != null) step();
    endtask

    function void set_profile(dtcm_profile profile);
      foreach (driver[r]) driver[r].profile = profile;
    endfunction

    function dtcm_profile random_profile(bit full_load);
      dtcm_profile profile = new();
      profile.idle_percent    = full_load ? 0 : rng.below(80);
      profile.bank_span       = 1 + rng.below(DTCM_BANKS);
      profile.bank_base       = rng.below(DTCM_BANKS);
      profile.max_banks       = 1 + rng.below(3);
      profile.row_span        = 1 + rng.below(8);
      profile.far_row_percent = rng.below(20);
      foreach (profile.kind_weight[k]) profile.kind_weight[k] = rng.below(5);
      profile.kind_weight[0] += 1;
      return profile;
    endfunction

    function void phase_report(string name);
      string line = $sformatf("%s: longest wait", name);
      foreach (driver[r]) begin
        line = {line, $sformatf(" %0d/%0d", max_wait[r], bound_of(r))};
        max_wait[r] = 0;
      end
      $display("%s (wait/bound per requester)", line);
    endfunction

    function void report();
      $display("cycles %0d, reads checked %0d, read-modify-writes %0d, multi-grant cycles %0d",
               cycle, reads_checked, rmw_grants, multi_grant_cycles);
      foreach (driver[r]) begin
        $display("requester %0d: grants %0d, longest wait %0d, bound %0d", r, grants[r],
                 max_wait[r], bound_of(r));
      end
    endfunction
  endclass

endpackage

// ============================================================================
// cas_dtcm_tb_pkg.sv : DTCM testbench classes
// ============================================================================
package cas_dtcm_tb_pkg;
  import cas_pkg::*;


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
    logic   [DTCM_BANKS-1:0]            rd;
    logic   [DTCM_BANKS-1:0][      7:0] be;
    logic   [DTCM_BANKS-1:0][     63:0] wdata;

    function bit is_rmw(int bank);
      bit partial = 1'b0;
      for (int h = 0; h < 2; h++) begin
        logic [3:0] half = be[bank][h*HALF_BYTES+:HALF_BYTES];
        if (half != 4'h0 && half != 4'hF) partial = 1'b1;
      end
      return be[bank] != '0 && (rd[bank] || partial);
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Reference memory
  // --------------------------------------------------------------------------
  class dtcm_model;
    logic [63:0] data[longint];
    logic [ 7:0] known[longint];

    function longint key(int bank, int row);
      return longint'(bank) * 65536 + longint'(row);
    endfunction

    function void read(int bank, int row, output logic [63:0] value, output logic [7:0] mask);
      longint k = key(bank, row);
      value = data.exists(k) ? data[k] : '0;
      mask  = known.exists(k) ? known[k] : '0;
    endfunction

    function void write(int bank, int row, logic [7:0] be, logic [63:0] value);
      longint k = key(bank, row);
      logic [63:0] old = data.exists(k) ? data[k] : '0;
      logic [7:0] mask = known.exists(k) ? known[k] : '0;
      for (int b = 0; b < 8; b++) begin
        if (be[b]) old[b*8+:8] = value[b*8+:8];
      end
      data[k]  = old;
      known[k] = mask | be;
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
          KIND_READ:       request.rd[bank] = 1'b1;
          KIND_WRITE_FULL: request.be[bank] = full_halves();
          KIND_WRITE_PARTIAL: begin
            request.be[bank] = (k == partial_bank) ?
                partial_halves() : (rng.chance(50) ? full_halves() : partial_halves());
          end
          default: begin
            request.rd[bank] = 1'b1;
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
          vif.rd[b]    = rng.chance(50);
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
    logic                      [DTCM_BANKS-1:0]       expect_banks       [NUM_REQ];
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
      foreach (grants[r]) begin
        grants[r]        = 0;
        max_wait[r]      = 0;
        last_id[r]       = -1;
        expect_rvalid[r] = 1'b0;
      end
    endfunction

    function void attach(int r, virtual cas_dtcm_if #(.ROW_W(ROW_W)) vif);
      driver[r] = new(r, vif, seed);
    endfunction

    function void fail(string message);
      errors++;
      if (errors == 1) first_error = message;
      if (errors <= 20) $display("[%0t] ERROR cycle %0d: %s", $time, cycle, message);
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
      #(SAMPLE_DELAY);
      sample ();
      cycle++;
    endtask

    function void sample ();
      logic [DTCM_BANKS-1:0] taken = '0;
      bit                    urgent_model    [NUM_REQ];
      int                    granted_now = 0;

      busy      = busy_next;
      busy_next = '0;

      // Read data of last cycle's grants
      foreach (driver[r]) begin
        bit rvalid = driver[r].vif.rvalid;
        if (rvalid !== expect_rvalid[r]) begin
          fail($sformatf("requester %0d rvalid %b, expected %b", r, rvalid, expect_rvalid[r]));
        end else if (rvalid) begin
          for (int b = 0; b < DTCM_BANKS; b++) begin
            if (expect_banks[r][b]) begin
              logic [63:0] got = driver[r].vif.rdata[b];
              for (int k = 0; k < 8; k++) begin
                if (expect_known[r][b][k] && got[k*8+:8] !== expect_data[r][b][k*8+:8]) begin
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

          expect_banks[r]  = request.bank_sel & request.rd;
          expect_rvalid[r] = expect_banks[r] != '0;
          for (int b = 0; b < DTCM_BANKS; b++) begin
            if (!request.bank_sel[b]) continue;
            model.read(b, int'(request.row[b]), expect_data[r][b], expect_known[r][b]);
            if (request.be[b] != '0)
              model.write(b, int'(request.row[b]), request.be[b], request.wdata[b]);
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
      ctl.rst = 1'b1;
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

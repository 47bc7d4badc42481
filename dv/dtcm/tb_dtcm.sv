// ============================================================================
// tb_dtcm.sv : DTCM unit testbench top
// ============================================================================
module tb_dtcm
  import cas_pkg::*;
  import cas_dtcm_tb_pkg::*;
#(
    parameter int ROW_W = DTCM_ROW_W_M
);


  localparam int HALF_PERIOD = 5;
  localparam int SHARE_CYCLES = 10000;
  localparam real SHARE_TOLERANCE = 0.10;
  localparam int WRR_CYCLES = 600;

  // --------------------------------------------------------------------------
  // Clock, ports and unit
  // --------------------------------------------------------------------------
  cas_dtcm_tb_ctl_if ctl ();
  cas_dtcm_if #(.ROW_W(ROW_W)) ls0_if ();
  cas_dtcm_if #(.ROW_W(ROW_W)) ls1_if ();
  cas_dtcm_if #(.ROW_W(ROW_W)) dma_if ();
  cas_dtcm_if #(.ROW_W(ROW_W)) host_if ();
  cas_regbus_if ecc_rb ();

  assign ecc_rb.req    = ctl.rb_req;
  assign ecc_rb.we     = ctl.rb_we;
  assign ecc_rb.addr   = {PAGE_SYS, ctl.rb_offset};
  assign ecc_rb.wdata  = ctl.rb_wdata;
  assign ecc_rb.priv   = 1'b1;
  assign ecc_rb.host   = ctl.rb_host;
  assign ecc_rb.commit = 1'b1;
  assign ecc_rb.drain  = 1'b0;
  assign ctl.rb_err    = ecc_rb.err;
  assign ctl.rb_rdata  = ecc_rb.rdata;

  initial begin
    ctl.clk = 1'b0;
    forever #(HALF_PERIOD) ctl.clk = !ctl.clk;
  end

  cas_dtcm #(
      .ROW_W(ROW_W)
  ) u_dut (
      .clk              (ctl.clk),
      .rst              (ctl.rst),
      .ls_rst           (1'b0),
      .ls0              (ls0_if.arbiter),
      .ls1              (ls1_if.arbiter),
      .dma              (dma_if.arbiter),
      .host             (host_if.arbiter),
      .cfg              (ctl.cfg),
      .urgent           (ctl.urgent),
      .wait_cycles      (ctl.wait_cycles),
      .ecc_rb           (ecc_rb),
      .mpu_lock         (ctl.lock),
      .ecc_corrected    (ctl.ecc_corrected),
      .ecc_uncorrectable(ctl.ecc_uncorrectable)
  );

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  dtcm_env #(ROW_W) env;
  int unsigned      seed;
  string            test;

  function automatic void set_cfg(int unsigned weight[NUM_REQ], int unsigned bound[NUM_REQ]);
    for (int r = 0; r < NUM_REQ; r++) begin
      ctl.cfg.weight[r] = ARB_WEIGHT_W'(weight[r]);
      ctl.cfg.bound[r]  = ARB_BOUND_W'(bound[r]);
    end
  endfunction

  function automatic void reset_cfg();
    for (int r = 0; r < NUM_REQ; r++) begin
      ctl.cfg.weight[r] = ARB_WEIGHT_W'(1);
      ctl.cfg.bound[r]  = ARB_BOUND_W'(ARB_BOUND_RST);
    end
  endfunction

  function automatic void random_cfg(bit below_min);
    for (int r = 0; r < NUM_REQ; r++) begin
      ctl.cfg.weight[r] = ARB_WEIGHT_W'(env.rng.next());
      ctl.cfg.bound[r] = below_min ? ARB_BOUND_W'(env.rng.below(BOUND_MIN)) :
          ARB_BOUND_W'(BOUND_MIN + env.rng.below((1 << ARB_BOUND_W) - BOUND_MIN));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  task automatic test_random(int phases);
    reset_cfg();
    for (int phase = 0; phase < phases; phase++) begin
      env.set_profile(env.random_profile(phase % 2 == 1));
      env.run(2000);
    end
    env.drain();
  endtask

  task automatic test_stress();
    dtcm_profile profile;
    for (int phase = 0; phase < 12; phase++) begin
      if (phase < 6) reset_cfg();
      else random_cfg(phase % 2 == 0);
      profile                 = env.random_profile(1'b1);
      profile.bank_span       = 1 + phase % 3;
      profile.kind_weight     = '{1, 1, 4, 4};
      profile.far_row_percent = 0;
      env.set_profile(profile);
      env.run(2000);
      env.drain();
      env.phase_report($sformatf("stress phase %0d, %0d banks", phase, profile.bank_span));
    end
  endtask

  task automatic test_bounds();
    for (int phase = 0; phase < 12; phase++) begin
      random_cfg(phase % 4 == 3);
      env.set_profile(env.random_profile(phase % 2 == 1));
      env.run(1500);
      env.drain();
      env.phase_report($sformatf("bounds phase %0d", phase));
    end
  endtask

  task automatic test_reset();
    reset_cfg();
    for (int phase = 0; phase < 20; phase++) begin
      env.set_profile(env.random_profile(phase % 2 == 1));
      env.run(50 + int'(env.rng.below(400)));
      env.reset(1 + int'(env.rng.below(4)));
    end
    env.run(500);
    env.drain();
  endtask

  task automatic test_share();
    int unsigned weight          [NUM_REQ] = '{1, 2, 3, 4};
    int unsigned bound           [NUM_REQ] = '{63, 63, 63, 63};
    longint      start           [NUM_REQ];
    longint      total = 0;
    int          weight_sum = 0;
    dtcm_profile profile = new();

    set_cfg(weight, bound);
    profile.idle_percent    = 0;
    profile.bank_base       = env.rng.below(DTCM_BANKS);
    profile.bank_span       = 1;
    profile.max_banks       = 1;
    profile.far_row_percent = 0;
    env.set_profile(profile);
    env.run(100);
    foreach (start[r]) start[r] = env.grants[r];
    env.run(SHARE_CYCLES);
    foreach (start[r]) begin
      total += env.grants[r] - start[r];
      weight_sum += int'(weight[r]);
    end
    foreach (start[r]) begin
      real share = real'(env.grants[r] - start[r]) / real'(total);
      real target = real'(weight[r]) / real'(weight_sum);
      $display("share: requester %0d weight %0d got %0.4f, target %0.4f", r, weight[r], share,
               target);
      if (share < target * (1.0 - SHARE_TOLERANCE) || share > target * (1.0 + SHARE_TOLERANCE))
        env.fail($sformatf("requester %0d share %0.4f outside 10%% of %0.4f", r, share, target));
    end
    env.drain();
  endtask

  // --------------------------------------------------------------------------
  // Error correction
  // --------------------------------------------------------------------------
  // Flips of weight 0, 1 and 2 over the 39 bits go into the next write of a
  // random requester through the injection register, while all four
  // requesters run. Every read half, error flag and the log are judged by the
  // bench's model.
  function automatic logic [38:0] random_flips();
    logic [38:0] mask = '0;
    int unsigned weight = env.rng.below(3);
    while ($countones(mask) < weight) mask[env.rng.below(39)] = 1'b1;
    return mask;
  endfunction

  task automatic check_log(string when);
    logic [31:0] status = {30'd0, env.uncorrectable_reads != 0, env.corrected_reads != 0};
    env.reg_expect(SYS_ECC_STATUS, status, {when, " ECC_STATUS"});
    if (env.logged) begin
      env.reg_expect(SYS_ECC_ADDR, env.logged_addr, {when, " ECC_ADDR"});
      env.reg_expect(SYS_ECC_INFO, {15'd0, env.logged_kind, 6'd0, 2'(env.logged_req), 1'b0,
                                    env.logged_syndrome}, {when, " ECC_INFO"});
    end
    env.reg_access(1'b0, SYS_ECC_COUNT, '0);
    if (env.rb_rdata > 32'(env.corrected_reads) ||
        (env.corrected_reads != 0 && env.rb_rdata == 0)) begin
      env.fail($sformatf("%s ECC_COUNT %0d for %0d corrected reads without write-back", when,
                         env.rb_rdata, env.corrected_reads));
    end
    $display("%s: %0d injections, %0d corrected and %0d uncorrectable half reads, count %0d",
             when, env.injections, env.corrected_reads, env.uncorrectable_reads, env.rb_rdata);
  endtask

  // A corrected read loads the write-back entry in the cycle after it. A write
  // to the same half in that cycle or the next, from any requester and as a
  // direct write or a read-modify-write, must win over the write-back.
  task automatic ecc_write_after_read();
    int row = 0;
    foreach (env.driver[r]) env.driver[r].enable = 1'b0;
    for (int writer = 0; writer < NUM_REQ; writer++) begin
      for (int gap = 1; gap <= 2; gap++) begin
        for (int partial = 0; partial < 2; partial++) begin
          int bank = int'(env.rng.below(DTCM_BANKS));
          int reader = (writer + 1) % NUM_REQ;
          env.reg_write(SYS_ECC_INJ_DATA, 32'h1 << env.rng.below(32));
          env.reg_write(SYS_ECC_INJ_CTRL, {15'd0, 1'b1, 6'd0, 2'(reader), 8'd0});
          env.issue(reader, bank, row, 2'b00, 8'hFF, env.rng.word());
          env.issue(reader, bank, row, 2'b11, 8'h00, '0);
          repeat (gap - 1) env.step();
          env.issue(writer, bank, row, 2'b00, partial ? 8'h01 : 8'h0F, env.rng.word());
          repeat (6) env.step();
          env.issue(REQ_HOST, bank, row, 2'b11, 8'h00, '0);
          env.step();
        end
      end
    end
  endtask

  task automatic inject_traffic(int injections);
    foreach (env.driver[r]) env.driver[r].enable = 1'b1;
    repeat (injections) begin
      logic [38:0] mask = random_flips();
      env.reg_write(SYS_ECC_INJ_DATA, mask[31:0]);
      env.reg_write(SYS_ECC_INJ_CTRL, {15'd0, 1'b1, 6'd0, 2'(env.rng.below(NUM_REQ)), 1'b0,
                                       mask[38:32]});
      env.run(5 + int'(env.rng.below(40)));
    end
  endtask

  // Every error register reads 0 after a reset, the log's fields included
  task automatic check_reset_values(string when);
    logic [11:0] offsets[7] = '{
        SYS_ECC_CTRL,
        SYS_ECC_STATUS,
        SYS_ECC_COUNT,
        SYS_ECC_ADDR,
        SYS_ECC_INFO,
        SYS_ECC_INJ_DATA,
        SYS_ECC_INJ_CTRL
    };
    foreach (offsets[index]) begin
      env.reg_expect(offsets[index], 32'h0, $sformatf("%s register %03h", when, offsets[index]));
    end
  endtask

  task automatic test_ecc(int phases);
    dtcm_profile profile = new();
    check_reset_values("reset");
    reset_cfg();
    profile.idle_percent    = 20;
    profile.row_span        = 6;
    profile.far_row_percent = 0;
    profile.kind_weight     = '{4, 2, 3, 3};
    env.set_profile(profile);
    env.fill(profile.row_span + 1);
    env.reg_write(SYS_ECC_CTRL, 32'h1);
    ecc_write_after_read();
    env.drain();

    for (int phase = 0; phase < phases; phase++) begin
      inject_traffic(40);
      env.drain();
      check_log($sformatf("ecc phase %0d", phase));
      env.reg_write(SYS_ECC_STATUS, 32'h3);
      env.reg_write(SYS_ECC_COUNT, 32'h0);
      env.ecc_clear_log();
      env.reg_expect(SYS_ECC_STATUS, 32'h0, "ECC_STATUS after clear");
      env.reg_expect(SYS_ECC_COUNT, 32'h0, "ECC_COUNT after clear");

      // Stored bits pass unchanged with the check off. The rows are written
      // whole first, so that no write-back is left from the phase before.
      if (phase == 1) begin
        env.fill(profile.row_span + 1);
        env.reg_write(SYS_ECC_CTRL, 32'h0);
        inject_traffic(10);
        env.drain();
        check_log("check off");
        env.reg_write(SYS_ECC_CTRL, 32'h1);
      end
    end
    if (env.injections == 0) env.fail("no flip was injected");

    // A read in every cycle leaves the bank no idle cycle for the write-back,
    // so each read counts until the count saturates
    env.reg_write(SYS_ECC_STATUS, 32'h3);
    env.reg_write(SYS_ECC_COUNT, 32'h0);
    env.reg_write(SYS_ECC_INJ_DATA, 32'h0000_0008);
    env.reg_write(SYS_ECC_INJ_CTRL, {15'd0, 1'b1, 6'd0, 2'(REQ_LS0), 8'd0});
    env.issue(REQ_LS0, 0, 0, 2'b00, 8'h0F, env.rng.word());
    repeat ((1 << ECC_COUNT_W) + 16) env.issue(REQ_LS0, 0, 0, 2'b01, 8'h00, '0);
    env.reg_expect(SYS_ECC_COUNT, 32'h0000_FFFF, "ECC_COUNT after 65,552 corrected reads");
    env.ecc_clear_log();

    // Locked against the host, open to the core
    ctl.lock = 1'b1;
    env.reg_access(1'b1, SYS_ECC_CTRL, 32'h0);
    if (!env.rb_err) env.fail("host write to ECC_CTRL accepted while locked");
    env.reg_expect(SYS_ECC_CTRL, 32'h1, "ECC_CTRL after a locked host write");
    env.reg_access(1'b1, SYS_ECC_INJ_CTRL, 32'h0001_0000);
    if (!env.rb_err) env.fail("host write to ECC_INJ_CTRL accepted while locked");
    env.reg_access(1'b1, SYS_ECC_CTRL, 32'h0, 1'b0);
    if (env.rb_err) env.fail("core write to ECC_CTRL refused while locked");
    env.reg_expect(SYS_ECC_CTRL, 32'h0, "ECC_CTRL after a core write");
    ctl.lock = 1'b0;
    env.reg_access(1'b1, SYS_ECC_ADDR, 32'h0);
    if (!env.rb_err) env.fail("write to ECC_ADDR accepted");
    env.reg_access(1'b0, 12'h0FC, 32'h0);
    if (!env.rb_err) env.fail("read of an unmapped error register accepted");

    // A reset clears the log of an uncorrectable error of LS1, the count and
    // the injection armed for the host, which makes no write here
    foreach (env.driver[r]) env.driver[r].enable = 1'b0;
    env.drain();
    env.reg_write(SYS_ECC_CTRL, 32'h1);
    env.reg_write(SYS_ECC_STATUS, 32'h3);
    env.ecc_clear_log();
    env.reg_write(SYS_ECC_INJ_DATA, 32'h0000_0003);
    env.reg_write(SYS_ECC_INJ_CTRL, {15'd0, 1'b1, 6'd0, 2'(REQ_LS1), 8'd0});
    env.issue(REQ_LS1, 1, 0, 2'b00, 8'hFF, env.rng.word());
    env.issue(REQ_LS1, 1, 0, 2'b11, 8'h00, '0);
    repeat (6) env.step();
    env.reg_write(SYS_ECC_INJ_DATA, 32'h0000_0100);
    env.reg_write(SYS_ECC_INJ_CTRL, {15'd0, 1'b1, 6'd0, 2'(REQ_HOST), 8'h01});
    if (!env.logged || !env.logged_kind || env.logged_req != REQ_LS1) begin
      env.fail("no uncorrectable error of LS1 logged before the reset");
    end
    env.reg_expect(SYS_ECC_STATUS, 32'h2, "ECC_STATUS before the reset");
    env.reg_expect(SYS_ECC_ADDR, env.logged_addr, "ECC_ADDR before the reset");
    env.reg_expect(SYS_ECC_INFO, {15'd0, 1'b1, 6'd0, 2'(REQ_LS1), 1'b0, env.logged_syndrome},
                   "ECC_INFO before the reset");
    env.reg_access(1'b0, SYS_ECC_COUNT, '0);
    if (env.rb_rdata == 0) env.fail("ECC_COUNT at 0 before the reset");
    env.reg_expect(SYS_ECC_INJ_DATA, 32'h0000_0100, "ECC_INJ_DATA before the reset");
    env.reg_expect(SYS_ECC_INJ_CTRL, {15'd0, 1'b1, 6'd0, 2'(REQ_HOST), 8'h01},
                   "ECC_INJ_CTRL before the reset");
    env.reset(2);
    check_reset_values("after reset");
  endtask

  // --------------------------------------------------------------------------
  // Weighted round-robin order
  // --------------------------------------------------------------------------
  // Every requester asks for the same bank in every cycle, so exactly one is
  // granted a cycle. While a requester waits, counted from its own last grant,
  // no other requester may be granted more times than its weight.
  // With keep set the weights change at each phase while every requester
  // keeps its traffic, with no reset between. A requester's credit left from
  // the old round is cut to its new weight, so in one wait it may be granted
  // that credit, at most the smaller of its old and new weight, beside a
  // round of its new weight. The bound of such a phase allows that sum; a
  // credit kept from a larger old weight exceeds it.
  task automatic test_wrr(int phases, bit keep = 1'b0);
    int unsigned weight        [NUM_REQ];
    int unsigned weight_eff    [NUM_REQ];
    int unsigned carried       [NUM_REQ];
    int unsigned bound         [NUM_REQ] = '{63, 63, 63, 63};
    longint      grants_before [NUM_REQ];
    int          most          [NUM_REQ];
    longint      checks = 0;
    longint      urgent_before;
    int          served        [NUM_REQ]                     [NUM_REQ];
    dtcm_profile profile;

    for (int phase = 0; phase < phases; phase++) begin
      bit partial = phase % 2 == 0;

      // Weights up to 7 with read-modify-writes and up to 15 without keep
      // every wait below the urgency threshold of bound 63
      foreach (weight[r]) begin
        carried[r]    = (phase == 0 || !keep) ? 0 : weight_eff[r];
        weight[r]     = env.rng.below(partial ? 8 : 16);
        weight_eff[r] = (weight[r] == 0) ? 1 : weight[r];
        most[r]       = 0;
      end
      set_cfg(weight, bound);
      profile                 = new();
      profile.idle_percent    = 0;
      profile.bank_base       = env.rng.below(DTCM_BANKS);
      profile.bank_span       = 1;
      profile.max_banks       = 1;
      profile.far_row_percent = 0;
      profile.kind_weight     = partial ? '{2, 1, 1, 1} : '{1, 1, 0, 0};
      env.set_profile(profile);
      if (!keep || phase == 0) env.reset(2);

      foreach (served[i, r]) served[i][r] = 0;
      urgent_before = env.urgent_cycles;
      repeat (WRR_CYCLES) begin
        foreach (grants_before[r]) grants_before[r] = env.grants[r];
        env.run(1);
        for (int i = 0; i < NUM_REQ; i++) begin
          if (env.grants[i] != grants_before[i]) begin
            foreach (served[i][r]) served[i][r] = 0;
            continue;
          end
          if (env.driver[i].pending == null) continue;
          for (int r = 0; r < NUM_REQ; r++) begin
            if (r == i || env.grants[r] == grants_before[r]) continue;
            served[i][r]++;
            checks++;
            if (served[i][r] > most[r]) most[r] = served[i][r];
            if (served[i][r] > int'(weight_eff[r]) +
                int'(carried[r] < weight_eff[r] ? carried[r] : weight_eff[r])) begin
              env.fail($sformatf(
                       "requester %0d granted %0d times while requester %0d waited, weight %0d",
                       r,
                       served[i][r],
                       i,
                       weight_eff[r]
                       ));
            end
          end
        end
      end
      if (env.urgent_cycles != urgent_before) begin
        env.fail($sformatf("wrr phase %0d reached urgency", phase));
      end
      if (!keep || phase == phases - 1) env.drain();
      $display("wrr phase %0d: weights %0d %0d %0d %0d, most grants in one wait %0d %0d %0d %0d",
               phase, weight_eff[0], weight_eff[1], weight_eff[2], weight_eff[3], most[0], most[1],
               most[2], most[3]);
    end
    if (checks == 0) env.fail("the round-robin order was never checked");
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (!$value$plusargs("test=%s", test)) test = "random";
    $display("tb_dtcm: test %s, seed %0d", test, seed);

    ctl.rst    = 1'b1;
    ctl.lock   = 1'b0;
    ctl.rb_req = 1'b0;
    env        = new(ctl, seed);
    env.attach(REQ_LS0, ls0_if);
    env.attach(REQ_LS1, ls1_if);
    env.attach(REQ_DMA, dma_if);
    env.attach(REQ_HOST, host_if);
    reset_cfg();
    env.reset(4);

    case (test)
      "random": test_random(8);
      "stress": test_stress();
      "bounds": test_bounds();
      "reset":  test_reset();
      "share":  test_share();
      "wrr":    test_wrr(8);
      "wrr_change": test_wrr(16, 1'b1);
      "ecc":    test_ecc(6);
      "all": begin
        test_random(4);
        test_stress();
        test_bounds();
        test_reset();
        test_share();
        test_wrr(8);
      end
      default:  env.fail($sformatf("unknown test %s", test));
    endcase

    env.report();
    if (env.reads_checked == 0) env.fail("no read was checked");
    if (env.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors, first: %s", env.errors, env.first_error);
      $fatal(1, "tb_dtcm failed");
    end
  end

endmodule

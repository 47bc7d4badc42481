// ============================================================================
// tb_vector.sv : vector slot testbench against the reference model
// ============================================================================
module tb_vector;
  import cas_pkg::*;
  import cas_vector_ref_pkg::*;
  import cas_vector_stim_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int RANDOM_CYCLES = 40_000;

  // --------------------------------------------------------------------------
  // Clock, watchdog and units of both builds
  // --------------------------------------------------------------------------
  logic      clk;
  logic      en;
  v_issue_t  issue   [2];
  v_result_t result_m[2];
  v_result_t result_n[2];
  int        cycle;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  cas_v0 #(
      .BUILD_M(1'b1)
  ) u_v0_m (
      .clk   (clk),
      .en    (en),
      .issue (issue[0]),
      .result(result_m[0])
  );

  cas_v1 #(
      .BUILD_M(1'b1)
  ) u_v1_m (
      .clk   (clk),
      .en    (en),
      .issue (issue[1]),
      .result(result_m[1])
  );

  cas_v0 #(
      .BUILD_M(1'b0)
  ) u_v0_n (
      .clk   (clk),
      .en    (en),
      .issue (issue[0]),
      .result(result_n[0])
  );

  cas_v1 #(
      .BUILD_M(1'b0)
  ) u_v1_n (
      .clk   (clk),
      .en    (en),
      .issue (issue[1]),
      .result(result_n[1])
  );

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  vector_stim stim;
  expect_t    expected   [2];
  v_issue_t   held       [2];
  bit         have_expect[2];
  int         errors;
  int         checks;
  int         op_checks  [2] [      64];
  int         sat_seen   [2] [STICKY_W];
  int         masked_seen[2];

  function automatic bit turbo_op(int slot, logic [OPND_W-1:0] op);
    int opc = int'(op[27:22]);
    return (slot == 0) ? (opc == 'h30) : (opc inside {'h38, 'h39});
  endfunction

  function automatic void compare(int slot, string build, v_result_t got);
    expect_t e = expected[slot];
    bit bad = 0;
    if (e.has_vd && got.vd !== e.vd) bad = 1;
    if (e.has_vd1 && got.vd1 !== e.vd1) bad = 1;
    if (e.has_rd && got.rd !== e.rd) bad = 1;
    if (e.has_pd && got.pd !== e.pd) bad = 1;
    if (got.sat !== e.sat) bad = 1;
    if (!bad) return;
    errors++;
    if (errors <= 10) begin
      $display("[ERROR] cycle %0d V%0d build %s op %h mask %h tail %h", cycle, slot, build,
               held[slot].op, held[slot].mask, held[slot].tail);
      $display("        va %h vb %h vd %h vd1 %h rs %h", held[slot].va, held[slot].vb,
               held[slot].vd, held[slot].vd1, held[slot].rs);
      $display("        got vd %h vd1 %h rd %h pd %h sat %b", got.vd, got.vd1, got.rd, got.pd,
               got.sat);
      $display("        exp vd %h vd1 %h rd %h pd %h sat %b", e.vd, e.vd1, e.rd, e.pd, e.sat);
    end
  endfunction

  // One cycle: drive at the falling edge, capture at the rising edge, check
  // the EX2 view after it (held stage-1 registers must keep their result)
  task automatic step(v_issue_t next0, v_issue_t next1, bit enable);
    @(negedge clk);
    issue[0] = next0;
    issue[1] = next1;
    en       = enable;
    @(posedge clk);
    if (enable) begin
      for (int slot = 0; slot < 2; slot++) begin
        held[slot]        = issue[slot];
        expected[slot]    = vector_ref::execute(slot, issue[slot]);
        have_expect[slot] = 1;
        op_checks[slot][issue[slot].op[27:22]]++;
        for (int b = 0; b < STICKY_W; b++) sat_seen[slot][b] += expected[slot].sat[b];
        if (issue[slot].mask != '1) masked_seen[slot]++;
      end
    end
    #1;
    for (int slot = 0; slot < 2; slot++) begin
      if (!have_expect[slot]) continue;
      checks++;
      compare(slot, "M", result_m[slot]);
      if (!turbo_op(slot, held[slot].op)) compare(slot, "N", result_n[slot]);
    end
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------
  v_issue_t directed[2][$];

  function automatic v_issue_t base_issue(int slot, int opc);
    v_issue_t issue_out = stim.random_issue(slot, opc);
    issue_out.mask = '1;
    issue_out.tail = '1;
    return issue_out;
  endfunction

  function automatic logic [OPND_W-1:0] with_f4(logic [OPND_W-1:0] op, int f4);
    op[6:3] = 4'(f4);
    return op;
  endfunction

  // Every pair of extreme lane values for each operation
  function automatic void add_extremes();
    v_issue_t issue_out;
    int n = stim.extremes.size();
    for (int slot = 0; slot < 2; slot++) begin
      int unsigned ops[$] = (slot == 0) ? stim.v0_ops : stim.v1_ops;
      foreach (ops[k]) begin
        for (int group = 0; group < n * n / LANES; group++) begin
          issue_out = base_issue(slot, ops[k]);
          for (int i = 0; i < LANES; i++) begin
            int pair = group * LANES + i;
            issue_out.va[16*i+:16] = stim.extremes[pair/n];
            issue_out.vb[16*i+:16] = stim.extremes[pair%n];
          end
          issue_out.rs = {stim.extremes[group], stim.extremes[(group+3)%n]};
          directed[slot].push_back(issue_out);
          issue_out.mask = stim.predicate_value();
          directed[slot].push_back(issue_out);
        end
      end
    end
  endfunction

  // Full-scale complex products and accumulator overflow in both directions
  function automatic void add_mac_limits();
    v_issue_t issue_out;
    logic [15:0] corner[4] = '{16'h8000, 16'h7FFF, 16'h8001, 16'hFFFF};
    for (int opc = 'h20; opc <= 'h29; opc++) begin
      if (opc == 'h27) continue;
      for (int pattern = 0; pattern < 16; pattern++) begin
        issue_out = base_issue(0, opc);
        for (int i = 0; i < LANES; i++) begin
          issue_out.va[16*i+:16] = corner[(pattern+i)%4];
          issue_out.vb[16*i+:16] = corner[(pattern/4+i/2)%4];
        end
        for (int i = 0; i < 4; i++) begin
          issue_out.vd[32*i+:32]  = (pattern % 2 == 0) ? 32'h7FFF_FFFF - 32'(i) :
              32'h8000_0000 + 32'(i);
          issue_out.vd1[32*i+:32] = (pattern % 2 == 0) ? 32'h8000_0000 : 32'h7FFF_FFFF;
        end
        issue_out.op = with_f4(issue_out.op, pattern);
        directed[0].push_back(issue_out);
      end
    end
  endfunction

  // Rounding ties and the sat16 edges of every shift
  function automatic void add_rounding_ties();
    v_issue_t issue_out;
    longint tie, value;
    for (int s = 0; s < 16; s++) begin
      tie = (s == 0) ? 0 : (longint'(1) << (s - 1));
      issue_out = base_issue(0, 'h27);
      issue_out.op = with_f4(issue_out.op, s);
      for (int i = 0; i < LANES; i++) begin
        case (i)
          0: value = (longint'(32767) << s) + tie - 1;
          1: value = (longint'(32767) << s) + tie;
          2: value = (longint'(-32768) << s) - tie;
          3: value = (longint'(-32768) << s) - tie - 1;
          4: value = tie;
          5: value = -tie;
          6: value = (longint'(5) << s) + tie;
          default: value = (longint'(-5) << s) + tie;
        endcase
        if (i < 4) issue_out.va[32*i+:32] = 32'(value);
        else issue_out.vb[32*(i-4)+:32] = 32'(value);
      end
      directed[0].push_back(issue_out);

      for (int opc = 'h28; opc <= 'h29; opc++) begin
        issue_out = base_issue(0, opc);
        issue_out.op = with_f4(issue_out.op, s);
        for (int i = 0; i < LANES; i++) begin
          issue_out.va[16*i+:16] = (i % 2 == 0) ? 16'h0001 : 16'hFFFF;
          value = ((longint'(i) - 4) << s) + tie;
          issue_out.vb[16*i+:16] = (s < 13) ? 16'(value) : 16'(tie);
        end
        if (opc == 'h29) begin
          for (int k = 0; k < 4; k++) issue_out.va[16*(2*k+1)+:16] = '0;
        end
        directed[0].push_back(issue_out);
      end
    end
  endfunction

  // Pack at its saturation edges and unpack at its scale limits
  function automatic void add_soft_bits();
    v_issue_t issue_out;
    longint limit, tie, edge_value;
    int widths[3] = '{8, 6, 4};
    for (int w = 0; w < 3; w++) begin
      limit = (longint'(1) << (widths[w] - 1)) - 1;
      for (int s = 0; s < 16; s++) begin
        tie = (s == 0) ? 0 : (longint'(1) << (s - 1));
        issue_out = base_issue(1, 'h30 + w);
        issue_out.op = with_f4(issue_out.op, s);
        for (int j = 0; j < 2 * LANES; j++) begin
          case (j % 4)
            0: edge_value = (limit << s) + tie - 1;
            1: edge_value = (limit << s) + tie;
            2: edge_value = (limit << s) - tie;
            default: edge_value = tie;
          endcase
          if (edge_value > 32767) edge_value = 32767;
          if (j >= LANES) edge_value = -edge_value;
          if (j == 2 * LANES - 1) edge_value = -32768;
          if (j < LANES) issue_out.va[16*j+:16] = 16'(edge_value);
          else issue_out.vb[16*(j-LANES)+:16] = 16'(edge_value);
        end
        directed[1].push_back(issue_out);
        issue_out.mask = 8'h5A;
        directed[1].push_back(issue_out);

        for (int group = 0; group < 2; group++) begin
          issue_out = base_issue(1, 'h33 + w);
          issue_out.op = with_f4(issue_out.op, s);
          issue_out.op[11:7] = 5'(group);
          for (int b = 0; b < VLEN / 8; b++) begin
            logic [7:0] pattern[4] = '{8'h80, 8'h7F, 8'hFF, 8'h01};
            issue_out.va[8*b+:8] = pattern[(b+s)%4];
          end
          directed[1].push_back(issue_out);
          issue_out.va   = stim.vector_value(0);
          issue_out.mask = 8'hA5;
          directed[1].push_back(issue_out);
        end
      end
    end
  endfunction

  // Metrics pinned at the lane limits with full-scale LLRs
  function automatic void add_turbo_limits();
    v_issue_t issue_out;
    logic [15:0] pinned[4] = '{16'h7FFF, 16'h8000, 16'h7FFE, 16'h8001};
    for (int pattern = 0; pattern < 128; pattern++) begin
      for (int slot = 0; slot < 2; slot++) begin
        issue_out = base_issue(slot, (slot == 0) ? 'h30 : 'h38 + pattern % 2);
        for (int i = 0; i < LANES; i++) begin
          issue_out.va[16*i+:16] = pinned[stim.below(4)];
          issue_out.vb[16*i+:16] = pinned[stim.below(4)];
        end
        issue_out.rs = {pinned[stim.below(4)], pinned[stim.below(4)]};
        if (pattern >= 64) issue_out.tail = stim.tail_value();
        directed[slot].push_back(issue_out);
      end
    end
  endfunction

  // Every sign pattern of full-scale butterfly inputs, so that each output
  // part meets -131072 and 131070 at every shift, direction and half
  function automatic void add_fft_limits();
    v_issue_t issue_out;
    logic [15:0] limit[2] = '{16'h8000, 16'h7FFF};
    for (int f4 = 0; f4 < 16; f4++) begin
      for (int group = 0; group < 64; group++) begin
        issue_out = base_issue(0, 'h32);
        issue_out.op = with_f4(issue_out.op, f4);
        for (int k = 0; k < 4; k++) begin
          int pattern = 4 * group + k;
          for (int p = 0; p < 2; p++) begin
            issue_out.va[16*(2*k+p)+:16]  = limit[(pattern>>(4*p))&1];
            issue_out.vd[16*(2*k+p)+:16]  = limit[(pattern>>(4*p+1))&1];
            issue_out.vb[16*(2*k+p)+:16]  = limit[(pattern>>(4*p+2))&1];
            issue_out.vd1[16*(2*k+p)+:16] = limit[(pattern>>(4*p+3))&1];
          end
        end
        if (group % 2 == 1) issue_out.mask = stim.predicate_value() & stim.tail_value();
        directed[0].push_back(issue_out);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // VFFT4 examples of the ISA
  // --------------------------------------------------------------------------
  // The expected values are typed from the text, so that the reference model
  // is checked as well as the slot.
  typedef logic signed [15:0] part_t;

  function automatic logic [VLEN-1:0] elements(part_t re, part_t im);
    logic [VLEN-1:0] v;
    for (int k = 0; k < 4; k++) v[32*k+:32] = {im, re};
    return v;
  endfunction

  function automatic v_issue_t fft_issue(int f4, logic [LANES-1:0] mask, logic [VLEN-1:0] x0,
                                         logic [VLEN-1:0] x1, logic [VLEN-1:0] x2,
                                         logic [VLEN-1:0] x3);
    v_issue_t issue_out = base_issue(0, 'h32);
    issue_out.op   = with_f4(issue_out.op, f4);
    issue_out.mask = mask;
    issue_out.va   = x0;
    issue_out.vd   = x1;
    issue_out.vb   = x2;
    issue_out.vd1  = x3;
    return issue_out;
  endfunction

  task automatic check_example(string name, v_issue_t example, logic [VLEN-1:0] vd,
                               logic [VLEN-1:0] vd1, bit sat);
    step(example, stim.random_for_slot(1), 1'b1);
    checks++;
    for (int build = 0; build < 2; build++) begin
      v_result_t got = (build == 0) ? result_m[0] : result_n[0];
      if (got.vd !== vd || got.vd1 !== vd1 || got.sat[STK_VALU] !== sat) begin
        errors++;
        $display("[ERROR] %s build %s: got vd %h vd1 %h sat %b", name, (build == 0) ? "M" : "N",
                 got.vd, got.vd1, got.sat[STK_VALU]);
        $display("        exp vd %h vd1 %h sat %b", vd, vd1, sat);
      end
    end
  endtask

  task automatic run_fft_examples();
    logic [VLEN-1:0] x0, x1, x2, x3;

    // Worked example, forward, s = 1
    x0 = elements(100, 200);
    x1 = elements(10, 20);
    x2 = elements(30, 40);
    x3 = elements(1, 2);
    check_example("worked example half 1", fft_issue(4'b1001, '1, x0, x1, x2, x3), elements(60, 109
                  ), elements(26, 85), 1'b0);
    check_example("worked example half 0", fft_issue(4'b0001, '1, x0, x1, x2, x3), elements(71, 131
                  ), elements(44, 76), 1'b0);

    // Saturating case, forward
    x0 = elements(32767, 32767);
    x1 = elements(-32767, 32767);
    x2 = elements(-32767, -32767);
    x3 = elements(32767, -32767);
    check_example("saturating case s 2", fft_issue(4'b0010, '1, x0, x1, x2, x3), elements(0, 0),
                  elements(32767, 32767), 1'b0);
    check_example("saturating case s 1", fft_issue(4'b0001, '1, x0, x1, x2, x3), elements(0, 0),
                  elements(32767, 32767), 1'b1);
    check_example("saturating case half 1", fft_issue(4'b1001, '1, x0, x1, x2, x3), elements(0, 0),
                  elements(0, 0), 1'b0);
    check_example("saturating case masked", fft_issue(4'b0001, '0, x0, x1, x2, x3), elements(0, 0),
                  elements(32767, 32767), 1'b0);
    check_example("saturating case one lane", fft_issue(4'b0001, 8'h40, x0, x1, x2, x3), elements(
                  0, 0), elements(32767, 32767), 1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic run_directed();
    add_extremes();
    add_mac_limits();
    add_rounding_ties();
    add_soft_bits();
    add_turbo_limits();
    add_fft_limits();
    run_fft_examples();
    $display("directed: %0d V0 and %0d V1 cases", directed[0].size(), directed[1].size());
    while (directed[0].size() > 0 || directed[1].size() > 0) begin
      v_issue_t next[2];
      for (int slot = 0; slot < 2; slot++) begin
        next[slot] = (directed[slot].size() > 0) ? directed[slot].pop_front() :
            stim.random_for_slot(slot);
      end
      step(next[0], next[1], 1'b1);
    end
  endtask

  task automatic run_random(int cycles);
    for (int n = 0; n < cycles; n++) begin
      step(stim.random_for_slot(0), stim.random_for_slot(1), stim.below(6) != 0);
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    string test;
    int    cycles;
    bit    missing;
    stim     = new();
    errors   = 0;
    checks   = 0;
    cycle    = 0;
    en       = 1'b0;
    issue[0] = '0;
    issue[1] = '0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = RANDOM_CYCLES;
    $display("test %s", test);

    case (test)
      "directed": run_directed();
      "random":   run_random(cycles);
      default: begin
        $display("[ERROR] unknown test %s", test);
        errors++;
      end
    endcase

    // Every legal operation was checked, and the random test saw every sticky flag
    missing = 0;
    foreach (stim.v0_ops[k]) if (op_checks[0][stim.v0_ops[k]] == 0) missing = 1;
    foreach (stim.v1_ops[k]) if (op_checks[1][stim.v1_ops[k]] == 0) missing = 1;
    if (missing) begin
      $display("[ERROR] an operation was never checked");
      errors++;
    end
    if (sat_seen[0][STK_MAC] == 0 || sat_seen[0][STK_VALU] == 0 || sat_seen[0][STK_TURBO] == 0 ||
        sat_seen[1][STK_PACK] == 0 || sat_seen[1][STK_VALU] == 0 || sat_seen[1][STK_TURBO] == 0) begin
      $display("[ERROR] a sticky flag was never expected");
      errors++;
    end
    for (int slot = 0; slot < 2; slot++) begin
      $display("V%0d sticky flags expected: scalar %0d mac %0d valu %0d pack %0d turbo %0d", slot,
               sat_seen[slot][0], sat_seen[slot][1], sat_seen[slot][2], sat_seen[slot][3],
               sat_seen[slot][4]);
    end
    $display("%0d checks in %0d cycles, %0d masked issues, %0d errors", checks, cycle,
             masked_seen[0] + masked_seen[1], errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

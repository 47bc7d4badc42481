// ============================================================================
// tb_turbo.sv : turbo butterfly testbench against the trellis reference
// ============================================================================
module tb_turbo;
  import cas_pkg::*;
  import cas_vector_ref_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int FRAME_BITS = 1024;
  localparam logic [5:0] OPC_ACSF = 6'h38;
  localparam logic [5:0] OPC_ACSB = 6'h39;
  localparam logic [5:0] OPC_EXT = 6'h30;

  // --------------------------------------------------------------------------
  // Clock, watchdog and units
  // --------------------------------------------------------------------------
  logic      clk;
  logic      en;
  v_issue_t  acs_issue;
  v_issue_t  ext_issue;
  v_result_t acs_result;
  v_result_t ext_result;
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

  cas_turbo_acs u_acs (
      .clk   (clk),
      .en    (en),
      .sel   (1'b1),
      .issue (acs_issue),
      .result(acs_result)
  );

  cas_turbo_ext u_ext (
      .clk   (clk),
      .en    (en),
      .sel   (1'b1),
      .issue (ext_issue),
      .result(ext_result)
  );

  // --------------------------------------------------------------------------
  // Stimulus and checks
  // --------------------------------------------------------------------------
  int errors;
  int checks;
  int saturated_steps;
  int pinned_steps;

  function automatic logic [OPND_W-1:0] encode(logic [5:0] opc, int lane);
    return {opc, 19'($urandom) & 19'h7FFF8, 3'(lane)};
  endfunction

  function automatic logic [15:0] llr(int profile);
    case (profile)
      0: return 16'($urandom);
      1: return (($urandom % 2) != 0) ? 16'h7FFF : 16'h8000;
      default: return 16'(int'($urandom % 2001) - 1000);
    endcase
  endfunction

  function automatic logic [VLEN-1:0] metrics(int profile);
    logic [VLEN-1:0] v;
    logic [15:0] pinned[4] = '{16'h7FFF, 16'h8000, 16'h7FFE, 16'h0000};
    for (int i = 0; i < LANES; i++) begin
      v[16*i+:16] = (profile == 1) ? pinned[$urandom%4] : 16'($urandom);
    end
    return v;
  endfunction

  function automatic v_issue_t make_issue(logic [5:0] opc, logic [VLEN-1:0] va, logic [VLEN-1:0] vb,
                                          logic [31:0] rs, logic [LANES-1:0] mask,
                                          logic [LANES-1:0] tail, logic [VLEN-1:0] vd, int lane);
    v_issue_t issue;
    issue       = '0;
    issue.valid = 1'b1;
    issue.op    = encode(opc, lane);
    issue.va    = va;
    issue.vb    = vb;
    issue.vd    = vd;
    issue.vd1   = {VLEN{1'b1}};
    issue.rs    = rs;
    issue.mask  = mask;
    issue.tail  = tail;
    return issue;
  endfunction

  function automatic void check(string what, v_issue_t issue, v_result_t got, expect_t e);
    checks++;
    if (got.vd === e.vd && got.sat === e.sat) return;
    errors++;
    if (errors <= 10) begin
      $display("[ERROR] cycle %0d %s op %h va %h vb %h vd %h rs %h mask %h tail %h", cycle, what,
               issue.op, issue.va, issue.vb, issue.vd, issue.rs, issue.mask, issue.tail);
      $display("        got %h sat %b, expected %h sat %b", got.vd, got.sat, e.vd, e.sat);
    end
  endfunction

  // Issue both units in one cycle and check the EX2 view after the edge;
  // with enable low the held results must not change
  task automatic step(v_issue_t acs_next, v_issue_t ext_next, bit enable, output v_result_t acs_out,
                      output v_result_t ext_out);
    static v_issue_t acs_held;
    static v_issue_t ext_held;
    static expect_t acs_expect;
    static expect_t ext_expect;
    static bit have_expect = 0;
    @(negedge clk);
    acs_issue = acs_next;
    ext_issue = ext_next;
    en        = enable;
    @(posedge clk);
    if (enable) begin
      acs_held    = acs_next;
      ext_held    = ext_next;
      acs_expect  = vector_ref::acs(acs_next);
      ext_expect  = vector_ref::ext(ext_next);
      have_expect = 1;
      if (acs_expect.sat[STK_TURBO]) saturated_steps++;
    end
    #1;
    if (have_expect) begin
      check("acs", acs_held, acs_result, acs_expect);
      check("ext", ext_held, ext_result, ext_expect);
    end
    acs_out = acs_result;
    ext_out = ext_result;
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic run_random(int cycles);
    v_result_t acs_out, ext_out;
    int profile;
    for (int n = 0; n < cycles; n++) begin
      profile = $urandom % 3;
      step(make_issue(
           (($urandom % 2) != 0) ? OPC_ACSF : OPC_ACSB,
           metrics(
               profile % 2
           ),
           metrics(
               0
           ),
           {
             llr(profile), llr(profile)
           },
           ($urandom % 3 == 0) ? LANES'($urandom) : '1,
           '1,
           metrics(
               0
           ),
           0
           ), make_issue(
           OPC_EXT,
           metrics(
               profile % 2
           ),
           metrics(
               profile % 2
           ),
           {
             llr(profile), llr(profile)
           },
           '1,
           ($urandom % 3 == 0) ? LANES'($urandom) : '1,
           metrics(
               0
           ),
           int'($urandom % LANES)
           ), ($urandom % 5) != 0, acs_out, ext_out);
    end
  endtask

  // Forward and backward recursions over one frame, interleaved on the ACS
  // unit as in the half-iteration kernel, then the extrinsic of every step.
  // The chains run on the unit's own outputs and are compared step by step
  // with a chain the reference model runs on its own outputs.
  task automatic run_frame(int profile);
    logic     [    31:0] branch_llr    [  FRAME_BITS];
    logic     [VLEN-1:0] alpha_ref     [FRAME_BITS+1];
    logic     [VLEN-1:0] beta_ref      [FRAME_BITS+1];
    logic     [VLEN-1:0] alpha_dut;
    logic     [VLEN-1:0] beta_dut;
    logic     [VLEN-1:0] extrinsic_ref;
    logic     [VLEN-1:0] extrinsic_dut;
    v_issue_t            forward;
    v_issue_t            backward;
    v_issue_t            idle_ext;
    v_result_t acs_out, ext_out;
    expect_t e;
    int      mismatches;

    for (int k = 0; k < FRAME_BITS; k++) branch_llr[k] = {llr(profile), llr(profile)};
    alpha_ref[0] = {{7{16'h8000}}, 16'h0000};
    beta_ref[FRAME_BITS] = (profile == 1) ? metrics(1) : '0;
    for (int k = 0; k < FRAME_BITS; k++) begin
      forward = make_issue(OPC_ACSF, alpha_ref[k], '0, branch_llr[k], '1, '1, '0, 0);
      e = vector_ref::acs(forward);
      alpha_ref[k+1] = e.vd;
      backward = make_issue(OPC_ACSB, beta_ref[FRAME_BITS-k], '0, branch_llr[FRAME_BITS-1-k], '1,
                            '1, '0, 0);
      e = vector_ref::acs(backward);
      beta_ref[FRAME_BITS-1-k] = e.vd;
    end

    idle_ext   = make_issue(OPC_EXT, '0, '0, '0, '1, '1, '0, 0);
    alpha_dut  = alpha_ref[0];
    beta_dut   = beta_ref[FRAME_BITS];
    mismatches = 0;
    for (int k = 0; k < FRAME_BITS; k++) begin
      forward = make_issue(OPC_ACSF, alpha_dut, '0, branch_llr[k], '1, '1, '0, 0);
      step(forward, idle_ext, 1'b1, acs_out, ext_out);
      alpha_dut = acs_out.vd;
      backward  = make_issue(OPC_ACSB, beta_dut, '0, branch_llr[FRAME_BITS-1-k], '1, '1, '0, 0);
      step(backward, idle_ext, 1'b1, acs_out, ext_out);
      beta_dut = acs_out.vd;
      if (alpha_dut !== alpha_ref[k+1] || beta_dut !== beta_ref[FRAME_BITS-1-k]) mismatches++;
      if (alpha_dut[15:0] !== 16'h0000 || beta_dut[15:0] !== 16'h0000) mismatches++;
      for (int i = 0; i < LANES; i++) begin
        if (alpha_dut[16*i+:16] inside {16'h7FFF, 16'h8000}) pinned_steps++;
      end
    end

    // Extrinsic values inserted lane by lane into one register per eight steps
    extrinsic_ref = '0;
    extrinsic_dut = '0;
    for (int k = 0; k < FRAME_BITS; k++) begin
      v_issue_t ext_next;
      if (k % LANES == 0) begin
        extrinsic_ref = '0;
        extrinsic_dut = '0;
      end
      ext_next = make_issue(OPC_EXT, alpha_ref[k], beta_ref[k+1], branch_llr[k], '1, '1,
                            extrinsic_dut, k % LANES);
      step(make_issue(OPC_ACSF, alpha_ref[k], '0, branch_llr[k], '1, '1, '0, 0), ext_next,
           ($urandom % 4) != 0 || k == 0, acs_out, ext_out);
      if (!en) begin
        k--;
        continue;
      end
      e = vector_ref::ext(
          make_issue(
              OPC_EXT, alpha_ref[k], beta_ref[k+1], branch_llr[k], '1, '1, extrinsic_ref, k % LANES)
      );
      extrinsic_ref = e.vd;
      extrinsic_dut = ext_out.vd;
      if (extrinsic_dut !== extrinsic_ref) mismatches++;
    end

    $display("frame profile %0d: %0d chain mismatches", profile, mismatches);
    errors += mismatches;
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    string test;
    errors          = 0;
    checks          = 0;
    saturated_steps = 0;
    pinned_steps    = 0;
    cycle           = 0;
    en              = 1'b0;
    acs_issue       = '0;
    ext_issue       = '0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    $display("test %s", test);

    case (test)
      "random": run_random(20_000);
      "frame": begin
        run_frame(2);
        run_frame(0);
      end
      "pinned": begin
        run_frame(1);
        run_random(2_000);
        if (saturated_steps == 0 || pinned_steps == 0) begin
          $display("[ERROR] no metric reached saturation");
          errors++;
        end
      end
      default: begin
        $display("[ERROR] unknown test %s", test);
        errors++;
      end
    endcase

    $display("%0d checks in %0d cycles, %0d saturating ACS steps, %0d pinned lanes, %0d errors",
             checks, cycle, saturated_steps, pinned_steps, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

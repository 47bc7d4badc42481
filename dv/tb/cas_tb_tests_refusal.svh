// ============================================================================
// cas_tb_tests_refusal.svh : VFFT4 and VVACS held by a DTCM refusal
// ============================================================================
class cas_refusal_tests extends cas_qpp_tests;
  localparam logic [31:0] HELD_AREA = 32'h2000;
  localparam logic [31:0] SIDE_AREA = 32'h4020;
  localparam logic [31:0] RESULT_AREA = 32'h6000;
  localparam logic [31:0] FLAG_AREA = 32'h7C00;
  localparam int COPIES = 2;
  localparam int TRIPS = 48;
  localparam int ROW_STEP = 64;

  // Loads of the held bundle, by the arbiter monitor
  int held_loads;
  int held_refused;
  int held_longest;

  function new(cas_env env, int seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------
  // In every copy the first bundle holds the VFFT4 or VVACS beside an LS0
  // load of banks 0 and 1, which the host keeps busy, and an LS1 load of
  // banks 4 and 5, so a wait of LS0 comes from the host or the DMA and never
  // from the other slot. The second bundle holds the other half or a second
  // VVACS and reads nothing the first writes, so it can commit in the cycle
  // the first is refused. The VFFT4 masks in p3 and p5 change every copy, and
  // VXOR changes the old destination lanes before the next trip. Every pair,
  // decision word and STICKY value is stored.
  //
  // Pointers: r1 held loads, r4 side loads, r6 and r7 results, r9 flags.
  function void refusal_body(cas_prog prog, bit fft);
    prog.li(1, HELD_AREA);
    prog.li(4, SIDE_AREA);
    prog.li(6, RESULT_AREA);
    prog.li(7, RESULT_AREA + 32'd16);
    prog.li(9, FLAG_AREA);
    prog.li(21, 32'(gen.range(0, 255)));
    prog.li(22, 32'(gen.range(0, 255)));
    prog.one(cas_enc::pmov(3, 21));
    prog.one(cas_enc::pmov(5, 22));
    clear_sticky(prog);

    prog.add_ref(cas_enc::loopi(0, 0, TRIPS, 0), "refusal_trips", FIX_END);
    prog.stop();
    for (int copy = 0; copy < COPIES; copy++) begin
      int vd = 8 + 4 * copy;
      int inverse = gen.range(0, 1);
      int shift = gen.range(0, 1);

      // Held bundle
      prog.add(fft ? cas_enc::vfft4(vd, 2, 4, 0, inverse, shift, 3) :
                     cas_enc::vvacs(vd, 2, 11, 16 + 2 * copy, copy));
      prog.add(cas_enc::m_imm("VLD", 16, 1, ROW_STEP / 16));
      prog.add(fft ? cas_enc::m_imm("VLD", 17, 4, ROW_STEP / 16) :
                     cas_enc::m_imm("LW", 11, 4, ROW_STEP / 4));
      prog.add(fft ? cas_enc::i("ADDI", 21, 21, 53) : cas_enc::i("ADDI", 22, 22, 3));
      prog.stop();

      // Skid bundle
      prog.add(fft ? cas_enc::vfft4(vd + 2, 2, 4, 1, inverse, shift + 2 * copy, 5) :
                     cas_enc::vvacs(vd + 2, 3, 13, 17 + 2 * copy, 3 - copy));
      prog.add(fft ? cas_enc::pmov(3, 22) : cas_enc::i("ADDI", 21, 21, 7));
      prog.stop();

      // Results out, old lanes changed for the next trip
      prog.add(cas_enc::m_imm("VST", vd, 6, 2));
      prog.add(cas_enc::m_imm("VST", vd + 1, 7, 2));
      prog.add(cas_enc::v0("VXOR", vd + 1, vd + 1, 17));
      prog.add(cas_enc::v1("VXOR", vd, vd, 16));
      prog.add(cas_enc::csrr(20, cas_pkg::CSR_STICKY));
      prog.stop();
      prog.add(cas_enc::m_imm("VST", vd + 2, 6, 2));
      prog.add(cas_enc::m_imm("VST", vd + 3, 7, 2));
      prog.add(cas_enc::v0("VXOR", vd + 3, vd + 3, 16));
      prog.add(cas_enc::v1("VXOR", vd + 2, vd + 2, 17));
      prog.add(fft ? cas_enc::r("ADD", 22, 22, 20) : cas_enc::r("XOR", 20, 20, 16 + 2 * copy));
      prog.stop();

      // New sources and masks
      prog.add(cas_enc::m_imm("SW", 20, 9, 1));
      prog.add(fft ? cas_enc::v0("VADD", 3, 3, 16) : cas_enc::v0("VADD", 2, 2, 16));
      prog.add(fft ? cas_enc::v1("VSUB", 5, 5, 17) : cas_enc::v1("VSUB", 7, 7, 16));
      prog.add(fft ? cas_enc::pmov(5, 21) : cas_enc::r("XOR", 13, 13, 11));
      prog.stop();
      clear_sticky(prog);
    end
    prog.label("refusal_trips");
  endfunction

  // --------------------------------------------------------------------------
  // Refusal evidence
  // --------------------------------------------------------------------------
  // Only the held bundle loads from HELD_AREA, and each load is counted once,
  // on its bank 0 grant. A grant that waited was refused in EX3, because the
  // monitor requires every LS request to be first presented in the cycle
  // after its bundle entered EX3.
  function void count_refusals();
    cas_arb_record record = cas_arb_record::get();
    held_loads   = 0;
    held_refused = 0;
    held_longest = 0;
    foreach (record.ls_log[index]) begin
      cas_ls_bank_t entry = record.ls_log[index];
      if (entry.port != cas_pkg::REQ_LS0 || !entry.rd || entry.addr[5:3] != 3'd0 ||
          entry.addr - HELD_AREA >= 32'(COPIES * TRIPS * ROW_STEP))
        continue;
      held_loads++;
      if (entry.wait_cycles > 0) held_refused++;
      if (entry.wait_cycles > held_longest) held_longest = entry.wait_cycles;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Held bundle under host and DMA load
  // --------------------------------------------------------------------------
  task automatic refusal_run(string name, bit fft);
    int weights[CHANNELS] = '{1, 2, 3, 4};
    desc_t descs[CHANNELS];
    cas_arb_record record = cas_arb_record::get();
    cas_prog prog = frame();
    bit reached;
    edge_values(prog);
    refusal_body(prog, fft);
    finish(prog);
    edge_data();
    dma_saturate(weights, descs);

    record.ls_log.delete();
    record.ls_logging = 1;
    load_stop         = 0;
    watch_stop        = 0;
    env.load_program(prog);
    foreach (descs[channel]) start_channel(channel);
    env.begin_run(prog);
    fork
      begin
        bit left_halt;
        env.wait_stop(200000, left_halt);
        watch_stop = 1;
        load_stop  = 1;
        env.end_run(prog, 200000, left_halt, reached);
      end
      host_load(HOST_AREA, 64, 1);
      watch_arbiter();
    join
    record.ls_logging = 0;
    dma_release(name, descs);

    count_refusals();
    $display("%s: %0d loads of the held bundle, %0d refused, longest wait %0d cycles", name,
             held_loads, held_refused, held_longest);
    judge_bounds(name);
    env.expect_equal($sformatf("%s: loads of the held bundle", name), held_loads,
                     COPIES * TRIPS);
    env.checks++;
    if (held_refused == 0) env.error($sformatf("%s: no load of the held bundle was refused", name));
    env.checks++;
    if (host_writes < 2) env.error($sformatf("%s: host load too light", name));
    env.checks++;
    if (env.sb.traps != 0)
      env.error($sformatf("%s: %0d traps in a program with none", name, env.sb.traps));
    if (reached) env.compare_state();
  endtask

  task automatic vfft4_refusal();
    refusal_run("vfft4_refusal", 1);
  endtask

  task automatic vvacs_refusal();
    refusal_run("vvacs_refusal", 0);
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "vfft4_refusal": vfft4_refusal();
      "vvacs_refusal": vvacs_refusal();
      default: super.run_test(name, known);
    endcase
  endtask
endclass

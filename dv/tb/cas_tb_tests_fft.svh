// ============================================================================
// cas_tb_tests_fft.svh : radix-4 FFT butterfly scenarios
// ============================================================================
class cas_fft_tests extends cas_viterbi_tests;
  localparam logic [31:0] FFT_AREA = 32'h5000;
  localparam logic [31:0] FFT_STORE = 32'h5800;
  localparam int TWIDDLE = 23170;
  localparam logic [4:0] VALU_FLAG = 5'b00100;
  localparam logic [4:0] MAC_FLAG = 5'b00010;

  function new(cas_env env, int seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Operands and expected values
  // --------------------------------------------------------------------------
  // One complex value in every element
  static function logic [127:0] splat(int re, int im);
    return {4{16'(im), 16'(re)}};
  endfunction

  static function logic [127:0] element(logic [127:0] value, int k, int re, int im);
    value[32*k+:32] = {16'(im), 16'(re)};
    return value;
  endfunction

  static function logic [31:0] part(logic [127:0] value, int k);
    return value[32*k+:32];
  endfunction

  // Output m as the four-point DFT sum of x[n] times (-j)^(mn), or (+j)^(mn)
  // for the inverse, before rounding
  static function longint dft(logic [127:0] x[4], int k, int m, bit inverse, bit imaginary);
    longint re = 0;
    longint im = 0;
    for (int n = 0; n < 4; n++) begin
      longint xr = longint'($signed(x[n][32*k+:16]));
      longint xi = longint'($signed(x[n][32*k+16+:16]));
      case ((m * n * (inverse ? 1 : 3)) % 4)
        0: begin
          re += xr;
          im += xi;
        end
        1: begin
          re -= xi;
          im += xr;
        end
        2: begin
          re -= xr;
          im -= xi;
        end
        default: begin
          re += xi;
          im -= xr;
        end
      endcase
    end
    return imaginary ? im : re;
  endfunction

  // The pair that a VFFT4 leaves in vd and vd + 1, and whether it clamps a
  // written part on an enabled lane
  static function bit butterfly(logic [127:0] x[4], int half, bit inverse, int shift,
                                logic [7:0] mask, ref logic [127:0] pair[2]);
    bit clamp = 0;
    for (int target = 0; target < 2; target++) begin
      for (int k = 0; k < 4; k++) begin
        for (int imaginary = 0; imaginary < 2; imaginary++) begin
          longint z = dft(x, k, 2 * half + target, inverse, imaginary);
          if (shift > 0) z = longint'($floor(real'(z) / real'(longint'(1) <<< shift) + 0.5));
          if (!mask[2*k+imaginary]) continue;
          if (z > 32767 || z < -32768) clamp = 1;
          if (z > 32767) z = 32767;
          if (z < -32768) z = -32768;
          pair[target][16*(2*k+imaginary)+:16] = 16'(z);
        end
      end
    end
    return clamp;
  endfunction

  task automatic load_vectors(logic [31:0] addr, logic [127:0] values[$]);
    logic [31:0] words[$];
    foreach (values[index]) for (int word = 0; word < 4; word++) words.push_back(values[index][32*word+:32]);
    env.load_data(addr, words);
  endtask

  function void load_registers(cas_prog prog, int first, int count, logic [31:0] addr);
    prog.li(1, addr);
    for (int index = 0; index < count; index++) prog.one(cas_enc::m_imm("VLD", first + index, 1, 1));
  endfunction

  function void clear_sticky(cas_prog prog);
    prog.one(cas_enc::csrw(R_ZERO, cas_pkg::CSR_STICKY));
  endfunction

  function void check_pair(string what, int vd, logic [127:0] pair[2]);
    env.expect_equal($sformatf("%s, v%0d", what, vd), env.model.v[vd], pair[0]);
    env.expect_equal($sformatf("%s, v%0d", what, vd + 1), env.model.v[vd+1], pair[1]);
  endfunction

  // --------------------------------------------------------------------------
  // Worst-case vectors and the twiddle W^16
  // --------------------------------------------------------------------------
  // At shift 2 the parts of y1 stay at 32,767 but VCMULR by (23170, -23170)
  // clamps 46,339 to 32,767. At shift 3 y1 is 16,384 and the product 23,170.
  // The inverse moves the peak output to y3.
  task automatic vfft4_worst();
    cas_prog prog = frame();
    logic [127:0] worst[$];
    int shifts[2] = '{2, 3};
    worst.push_back(splat(32767, 32767));
    worst.push_back(splat(-32767, 32767));
    worst.push_back(splat(-32767, -32767));
    worst.push_back(splat(32767, -32767));
    worst.push_back(splat(TWIDDLE, -TWIDDLE));
    env.load_random_data(gen);
    load_vectors(FFT_AREA, worst);
    load_registers(prog, 2, 5, FFT_AREA);

    foreach (shifts[index]) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        int base = 8 + 12 * index + 6 * inverse;
        int peak = inverse ? base + 3 : base + 1;
        int other = inverse ? base + 1 : base + 3;
        clear_sticky(prog);
        prog.one(cas_enc::vfft4(base, 2, 4, 0, inverse, shifts[index]));
        prog.one(cas_enc::vfft4(base + 2, 2, 4, 1, inverse, shifts[index]));
        prog.one(cas_enc::csrr(10 + 4 * index + 2 * inverse, cas_pkg::CSR_STICKY));
        prog.one(cas_enc::v0("VCMULR", base + 4, peak, 6, 15));
        prog.one(cas_enc::v0("VCMULR", base + 5, other, 6, 15));
        prog.one(cas_enc::csrr(11 + 4 * index + 2 * inverse, cas_pkg::CSR_STICKY));
      end
    end
    finish(prog);
    env.run_and_compare(prog);

    foreach (shifts[index]) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        int base = 8 + 12 * index + 6 * inverse;
        int peak = inverse ? base + 3 : base + 1;
        int other = inverse ? base + 1 : base + 3;
        string what = $sformatf("shift %0d, %s", shifts[index], inverse ? "inverse" : "forward");
        int level = (shifts[index] == 2) ? 32767 : 16384;
        env.expect_equal({what, ", y0"}, env.model.v[base], '0);
        env.expect_equal({what, ", y2"}, env.model.v[base+2], '0);
        env.expect_equal({what, ", peak output"}, env.model.v[peak], splat(level, level));
        env.expect_equal({what, ", other output"}, env.model.v[other], '0);
        env.expect_equal({what, ", STICKY after both halves"}, env.model.r[10+4*index+2*inverse],
                         32'd0);
        env.expect_equal({what, ", twiddle product"}, env.model.v[base+4],
                         splat((shifts[index] == 2) ? 32767 : 23170, 0));
        env.expect_equal({what, ", STICKY after VCMULR"}, env.model.r[11+4*index+2*inverse],
                         (shifts[index] == 2) ? MAC_FLAG : 5'd0);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Both halves with disjoint and overlapping destinations
  // --------------------------------------------------------------------------
  task automatic vfft4_halves();
    cas_prog prog = frame();
    logic [127:0] unit[$];
    logic [127:0] x[4];
    logic [127:0] pair[2];
    logic [127:0] expected_first[2];
    logic [127:0] expected_second[2];
    random_vectors();

    // x0 = 1 in element 0 and zero partners for the in-place case
    unit.push_back(element('0, 0, 1, 0));
    unit.push_back('0);
    load_vectors(FFT_AREA, unit);
    prime(prog);

    // Disjoint pairs, every direction and shift, as a kernel issues them
    prog.li(1, FFT_STORE);
    prog.li(4, FFT_STORE + 32'd512);
    for (int inverse = 0; inverse < 2; inverse++) begin
      for (int shift = 0; shift < 4; shift++) begin
        prog.one(cas_enc::vfft4(16, 2, 6, 0, inverse, shift));
        prog.one(cas_enc::vfft4(18, 2, 6, 1, inverse, shift));
        prog.add(cas_enc::m_imm("VST", 16, 4, 1));
        prog.add(cas_enc::m_imm("VST", 19, 1, 1));
        prog.stop();
      end
    end

    // Half 1 after half 0 in place reads the new v20 and v21
    prog.one(cas_enc::vfft4(20, 20, 22, 0, 0, 1));
    prog.one(cas_enc::vfft4(24, 20, 22, 1, 0, 1));

    // Half 1 first in place over x2 and x3, so that half 0 reads the new pair
    prog.one(cas_enc::vfft4(12, 10, 12, 1, 1, 2));
    prog.one(cas_enc::vfft4(14, 10, 12, 0, 1, 2));

    // One pair for every source and the destination, both halves
    prog.one(cas_enc::vfft4(26, 26, 26, 0, 0, 3));
    prog.one(cas_enc::vfft4(26, 26, 26, 1, 1, 0));

    // x0 = (1, 0) and the rest zero, in v0 to v3
    load_registers(prog, 0, 2, FFT_AREA);
    prog.one(cas_enc::v1("VMOV", 2, 1, 0));
    prog.one(cas_enc::v1("VMOV", 3, 1, 0));
    prog.one(cas_enc::vfft4(0, 0, 2, 0, 0, 0));
    prog.one(cas_enc::vfft4(4, 0, 2, 1, 0, 0));

    // Radix-2 with zero partners v1 and v3: the first keeps them, the second
    // writes over v1 and the third reads the damaged partner
    prog.one(cas_enc::v1("VMOV", 1, 3, 0));
    prog.one(cas_enc::vfft4(8, 0, 2, 0, 0, 1));
    prog.one(cas_enc::vfft4(0, 0, 2, 0, 1, 1));
    prog.one(cas_enc::vfft4(6, 0, 2, 0, 0, 1));
    finish(prog);
    env.run_and_compare(prog);

    // That case by the DFT form
    x[0] = element('0, 0, 1, 0);
    x[1] = '0;
    x[2] = '0;
    x[3] = '0;
    void'(butterfly(x, 0, 0, 0, 8'hFF, expected_first));
    x[0] = expected_first[0];
    x[1] = expected_first[1];
    void'(butterfly(x, 1, 0, 0, 8'hFF, expected_second));
    env.expect_equal("in place, y1 of x0 = 1", expected_first[1], element('0, 0, 1, 0));
    env.expect_equal("in place, y3 is 1 + j", expected_second[1], element('0, 0, 1, 1));
    pair[0] = env.model.v[4];
    pair[1] = env.model.v[5];
    env.expect_equal("in place, y2 from the new v0 and v1", pair[0], expected_second[0]);
    env.expect_equal("in place, y3 from the new v0 and v1", pair[1], expected_second[1]);
  endtask

  // --------------------------------------------------------------------------
  // Output parts at 131,070, -131,070 and -131,072
  // --------------------------------------------------------------------------
  // Each element of a set drives one part of one output to an end of its
  // range: every input part enters that sum once, with a sign found by the
  // DFT form, and takes 32,767 or -32,768 to match. Every set runs through
  // both halves at every shift, with STICKY cleared after each VFFT4.
  task automatic vfft4_extremes();
    cas_prog prog = frame();
    logic [127:0] sets[$];
    logic [127:0] last[4];
    int set_count = 0;
    env.load_random_data(gen);
    for (int inverse = 0; inverse < 2; inverse++) begin
      for (int target = 0; target < 16; target += 4) begin
        logic [127:0] x[4];
        foreach (x[n]) x[n] = '0;
        for (int k = 0; k < 4; k++) begin
          int output_index = (target + k) / 4;
          int imaginary = ((target + k) / 2) % 2;
          bit low = (target + k) % 2;
          for (int n = 0; n < 4; n++) begin
            for (int input_part = 0; input_part < 2; input_part++) begin
              logic [127:0] probe[4];
              longint sign;
              foreach (probe[p]) probe[p] = '0;
              probe[n][32*k+16*input_part+:16] = 16'd1;
              sign = dft(probe, k, output_index, inverse, imaginary);
              x[n][32*k+16*input_part+:16] = ((sign > 0) != low) ? 16'h7FFF : 16'h8000;
              if (sign == 0) x[n][32*k+16*input_part+:16] = 16'(gen.next());
            end
          end
        end
        foreach (x[n]) sets.push_back(x[n]);
        set_count++;
      end
    end

    // The two ends of y0, at which every input takes the same value
    sets.push_back(splat(-32768, 32767));
    sets.push_back(splat(-32768, 32767));
    sets.push_back(splat(-32768, 32767));
    sets.push_back(splat(-32768, 32767));
    set_count++;
    load_vectors(FFT_AREA, sets);

    prog.li(4, FFT_AREA);
    for (int set_index = 0; set_index < set_count; set_index++) begin
      for (int n = 0; n < 4; n++) prog.one(cas_enc::m_imm("VLD", 2 + n, 4, 1));
      for (int form = 0; form < 16; form++) begin
        int half = form % 2;
        int inverse = (form / 2) % 2;
        int shift = form / 4;
        prog.one(cas_enc::vfft4(8 + 2 * (form % 8), 2, 4, half, inverse, shift));
        clear_sticky(prog);
      end
    end
    finish(prog);
    env.run_and_compare(prog);

    // The last set against the DFT form
    foreach (last[n]) last[n] = sets[sets.size()-4+n];
    for (int form = 8; form < 16; form++) begin
      logic [127:0] pair[2];
      int half = form % 2;
      int inverse = (form / 2) % 2;
      int shift = form / 4;
      void'(butterfly(last, half, inverse, shift, 8'hFF, pair));
      check_pair($sformatf("y0 at its ends, half %0d inverse %0d shift %0d", half, inverse, shift),
                 8 + 2 * (form % 8), pair);
    end
  endtask

  // --------------------------------------------------------------------------
  // STICKY from written parts on enabled lanes only
  // --------------------------------------------------------------------------
  // The saturating case of the ISA clamps y1 forward and y3 inverse at
  // shifts 0 and 1. A half that writes the two zero outputs must leave STICKY
  // clear, and so must the clamping half when its lanes are disabled by p1 or
  // by a tail mask. The second set has element 0 at zero.
  task automatic vfft4_sticky();
    cas_prog prog = frame();
    logic [127:0] worst[$];
    worst.push_back(splat(32767, 32767));
    worst.push_back(splat(-32767, 32767));
    worst.push_back(splat(-32767, -32767));
    worst.push_back(splat(32767, -32767));
    for (int n = 0; n < 4; n++) worst.push_back(element(worst[n], 0, 0, 0));
    env.load_random_data(gen);
    load_vectors(FFT_AREA, worst);
    load_registers(prog, 2, 4, FFT_AREA);
    load_registers(prog, 12, 4, FFT_AREA + 32'd64);
    prog.one(cas_enc::pmov(1, R_ZERO));
    for (int index = 16; index < 24; index++) prog.one(cas_enc::vmovi(index % 2, index, index));
    clear_sticky(prog);

    // Unwritten half, then disabled lanes
    for (int shift = 0; shift < 2; shift++) begin
      prog.one(cas_enc::vfft4(8 + 2 * shift, 2, 4, 1, 0, shift));
      prog.one(cas_enc::vfft4(24 + 2 * shift, 2, 4, 0, 1, shift));
      prog.one(cas_enc::vfft4(16 + 2 * shift, 2, 4, 0, 0, shift, 1));
      prog.one(cas_enc::vfft4(20 + 2 * shift, 2, 4, 1, 1, shift, 1));
    end
    prog.one(cas_enc::csrr(10, cas_pkg::CSR_STICKY));

    // Tail of element 0 only
    prog.add_ref(cas_enc::loopi(0, 1, 2, 0), "tail_two", FIX_END);
    prog.stop();
    prog.one(cas_enc::vfft4(28, 12, 14, 0, 0, 0));
    prog.one(cas_enc::vfft4(30, 12, 14, 1, 1, 1));
    prog.label("tail_two");
    prog.one(cas_enc::csrr(11, cas_pkg::CSR_STICKY));

    // One enabled clamping lane, by p2 and by a tail of three lanes
    prog.li(12, 32'h0000_0080);
    prog.one(cas_enc::pmov(2, 12));
    prog.one(cas_enc::vfft4(8, 2, 4, 0, 0, 1, 2));
    prog.one(cas_enc::csrr(13, cas_pkg::CSR_STICKY));
    clear_sticky(prog);
    prog.add_ref(cas_enc::loopi(0, 1, 3, 0), "tail_three", FIX_END);
    prog.stop();
    prog.one(cas_enc::vfft4(28, 12, 14, 1, 1, 0));
    prog.label("tail_three");
    prog.one(cas_enc::csrr(14, cas_pkg::CSR_STICKY));
    finish(prog);
    env.run_and_compare(prog);

    env.expect_equal("STICKY after unwritten and disabled clamps", env.model.r[10], 32'd0);
    env.expect_equal("STICKY after a tail of element 0", env.model.r[11], 32'd0);
    env.expect_equal("STICKY after one clamping lane of p2", env.model.r[13], VALU_FLAG);
    env.expect_equal("STICKY after a tail of three lanes", env.model.r[14], VALU_FLAG);
    for (int index = 16; index < 24; index++)
      env.expect_equal($sformatf("v%0d under p1 = 0", index), env.model.v[index], {8{16'(index)}});
    env.expect_equal("y1 of one lane under p2", env.model.v[9][127:112], 16'h7FFF);
  endtask

  // --------------------------------------------------------------------------
  // Predicates and tail masks
  // --------------------------------------------------------------------------
  task automatic vfft4_masks();
    cas_prog prog = frame();
    int counts[4] = '{5, 13, 3, 1};
    logic [7:0] patterns[7] = '{8'h96, 8'h01, 8'h80, 8'h55, 8'hAA, 8'h3C, 8'hFE};
    logic [127:0] old[2];
    logic [127:0] x[4];
    logic [127:0] pair[2];
    random_vectors();
    prime(prog);
    for (int index = 1; index < 8; index++) begin
      prog.li(20, 32'(patterns[index-1]));
      prog.one(cas_enc::pmov(index, 20));
    end

    // Every predicate, into pairs that keep their old lanes
    for (int pred = 1; pred < 8; pred++) begin
      prog.one(cas_enc::vfft4(2 * (pred + 7), 2 * (pred % 4), 8, pred % 2, pred / 4, pred % 4, pred));
    end

    // Predicates written one to three bundles before their VFFT4
    for (int distance = 1; distance <= 3; distance++) begin
      prog.li(21, 32'(8'h5A << distance));
      prog.one(cas_enc::pmov(5, 21));
      fill(prog, distance - 1);
      prog.one(cas_enc::vfft4(20, 2, 4, distance % 2, 1, 2, 5));
      prog.one(cas_enc::v1("VCMPLT", 6, 3, 5));
      fill(prog, distance - 1);
      prog.one(cas_enc::vfft4(22, 4, 6, 1 - distance % 2, 0, 3, 6));
    end
    for (int index = 5; index < 7; index++) begin
      prog.li(20, 32'(patterns[index-1]));
      prog.one(cas_enc::pmov(index, 20));
    end

    // Element-mode tails with predicates
    foreach (counts[index]) begin
      string label = $sformatf("tail_%0d", index);
      prog.add_ref(cas_enc::loopi(0, 1, counts[index], 0), label, FIX_END);
      prog.stop();
      prog.one(cas_enc::vfft4(0, 2 + 2 * index, 8, 0, index % 2, index, 0));
      prog.add(cas_enc::vfft4(6, 10, 12, 1, 1, 3 - index, index + 1));
      prog.add(cas_enc::v1("VADD", 4, 4, 5, 0, 1));
      prog.stop();
      prog.label(label);
      prog.one(cas_enc::v0("VMOV", 2, 0, 0));
    end

    // Element loop with its count in a register
    prog.one(cas_enc::u("MOVI", 21, 6));
    prog.add_ref(cas_enc::loopr(0, 1, 21, 0), "tail_register", FIX_END);
    prog.stop();
    prog.one(cas_enc::vfft4(12, 12, 14, 1, 0, 2, 3));
    prog.one(cas_enc::vfft4(30, 12, 14, 0, 1, 1));
    prog.label("tail_register");
    finish(prog);
    env.run_and_compare(prog);

    // Predicate 0x96 on p1, against the DFT form over the loaded registers
    begin
      for (int reg_index = 0; reg_index < 32; reg_index++) begin
        logic [127:0] value;
        for (int word = 0; word < 4; word++)
          value[32*word+:32] = env.model.get_dtcm_word(VECTOR_AREA + 32'(16 * reg_index + 4 * word));
        if (reg_index == 2) x[0] = value;
        if (reg_index == 3) x[1] = value;
        if (reg_index == 8) x[2] = value;
        if (reg_index == 9) x[3] = value;
        if (reg_index == 16) old[0] = value;
        if (reg_index == 17) old[1] = value;
      end
    end
    pair = old;
    void'(butterfly(x, 1, 0, 1, 8'h96, pair));
    check_pair("predicate 0x96", 16, pair);
  endtask

  // --------------------------------------------------------------------------
  // Producers and consumers at distances 1 to 3
  // --------------------------------------------------------------------------
  // The consumer reads the pairs v10 and v12. A VFFT4 producer writes a
  // whole pair, and a VCMULR or a V1 producer writes one source alone.
  task automatic vfft4_hazards();
    cas_prog prog = frame();
    logic [31:0] marks[$];
    int mark_copy[logic [31:0]][$];
    bit reached;
    random_vectors();
    prime(prog);
    prog.li(1, VECTOR_AREA + 32'd512);
    prog.li(20, 32'h0000_0096);
    prog.one(cas_enc::pmov(1, 20));

    for (int distance = 1; distance <= 3; distance++) begin
      // Each source
      for (int source = 0; source < 4; source++) begin
        int written = 10 + source;
        prog.one(cas_enc::vfft4(written & ~1, 6, 8, distance % 2, source % 2, distance));
        fill(prog, distance - 1);
        prog.one(cas_enc::vfft4(20, 10, 12, source % 2, distance % 2, 3 - distance));
        prog.one(cas_enc::v0("VCMULR", written, 14 + source, 15 - source, 15));
        fill(prog, distance - 1);
        prog.one(cas_enc::vfft4(22, 10, 12, 1 - source % 2, 0, source));
        prog.one(cas_enc::v1("VSUB", written, 16 + source, 2));
        fill(prog, distance - 1);
        prog.one(cas_enc::vfft4(20, 10, 12, 0, 1, source));
      end

      // Both results read by VCMULR and VFFT4
      prog.one(cas_enc::vfft4(24, 2, 4, 0, 1, 2));
      fill(prog, distance - 1);
      prog.one(cas_enc::v0("VCMULR", 26, 25, 6, 15));
      prog.one(cas_enc::vfft4(24, 6, 8, 1, 0, 1));
      fill(prog, distance - 1);
      prog.one(cas_enc::v0("VCMULR", 27, 24, 25, 15));
      prog.one(cas_enc::vfft4(24, 2, 4, 1, 1, 3));
      fill(prog, distance - 1);
      prog.one(cas_enc::vfft4(28, 24, 24, 0, 0, 0));
      prog.one(cas_enc::vfft4(24, 6, 2, 0, 1, 0));
      fill(prog, distance - 1);
      prog.one(cas_enc::vfft4(28, 2, 24, 1, 0, 2));

      // Later writes of the pair must win
      prog.one(cas_enc::v0("VCMULR", 25, 2, 3, 15));
      fill(prog, distance - 1);
      prog.one(cas_enc::vfft4(24, 6, 8, 0, 0, 1));
      prog.one(cas_enc::vfft4(24, 6, 8, 1, 1, 2));
      fill(prog, distance - 1);
      prog.one(cas_enc::v0("VCMULR", 25, 2, 3, 15));
      prog.one(cas_enc::vfft4(24, 2, 4, 0, 0, 3));
      fill(prog, distance - 1);
      prog.add(cas_enc::v1("VMOV", 24, 9, 0));
      prog.add(cas_enc::m_imm("VST", 25, 1, 1));
      prog.stop();
      prog.one(cas_enc::m_imm("VST", 24, 1, 1));
    end

    // Loads into the odd sources at distances 1 to 5
    for (int distance = 1; distance <= 5; distance++) begin
      prog.add(cas_enc::m_imm("VLD", 3, 1, 1));
      prog.add(cas_enc::m_imm("VLD", 5, 4, 1));
      prog.stop();
      fill(prog, distance - 1);
      prog.one(cas_enc::vfft4(16, 2, 4, distance % 2, 1, distance % 4));
    end

    // A predicated VFFT4 keeps the disabled lanes of both registers, so each
    // old value written just before it must reach those lanes
    for (int distance = 1; distance <= 5; distance++) begin
      prog.one(cas_enc::v0("VCMULR", 18, 2, 6, 15));
      prog.one(cas_enc::v1("VSUB", 19, 7, 8));
      fill(prog, distance - 1);
      prog.one(cas_enc::vfft4(18, 2, 4, distance % 2, 0, 1, 1));
      prog.one(cas_enc::vfft4(18, 6, 8, 1, 1, 2));
      fill(prog, distance - 1);
      prog.one(cas_enc::vfft4(18, 18, 4, 0, 0, 3, 1));
      prog.one(cas_enc::m_imm("VLD", 19, 1, 1));
      fill(prog, distance - 1);
      prog.one(cas_enc::vfft4(18, 2, 18, 1, 0, 0, 1));
      prog.add(cas_enc::m_imm("VST", 18, 4, 1));
      prog.add(cas_enc::m_imm("VST", 19, 1, 1));
      prog.stop();
    end

    // Each VFFT4 reads the pair written two bundles before, the result
    // latency, so the chain must not stall
    fill(prog, 4);
    marks.push_back(prog.here());
    prog.one(cas_enc::csrr(22, cas_pkg::CSR_CYCLE));
    for (int index = 0; index < 12; index++) begin
      int source = (index < 2) ? 2 : 16 + 2 * ((index - 2) % 4);
      prog.add(cas_enc::vfft4(16 + 2 * (index % 4), source, (index % 3 == 0) ? 4 : source,
                              index % 2, index % 3 == 1, index % 4));
      if (index >= 2) prog.add(cas_enc::v1("VADD", 30, source, source + 1));
      prog.stop();
    end
    marks.push_back(prog.here());
    prog.one(cas_enc::csrr(23, cas_pkg::CSR_CYCLE));
    finish(prog);
    run_marked(prog, marks, mark_copy, reached);
    if (reached) check_window("vfft4_hazards, distance 2", mark_copy, marks[0], marks[1], 22, 23);
  endtask

  // --------------------------------------------------------------------------
  // Illegal forms and write conflicts
  // --------------------------------------------------------------------------
  task automatic vfft4_illegal();
    cas_prog prog = frame();
    int illegal_count = 0;
    logic [31:0] cases[$][$];
    random_vectors();
    prime(prog);
    prog.li(1, 32'h2000);
    prog.li(4, 32'h2100);

    // Forms
    for (int odd = 1; odd < 8; odd++) begin
      int vd = 10 + (odd & 1);
      int va = 2 + ((odd >> 1) & 1);
      int vb = 4 + ((odd >> 2) & 1);
      cases.push_back('{cas_enc::vfft4(vd, va, vb, odd % 2, odd / 4, odd % 4, odd)});
    end
    cases.push_back('{cas_enc::vfft4(31, 30, 28, 0, 0, 0)});
    cases.push_back('{cas_enc::vfft4(30, 31, 28, 1, 1, 3)});
    cases.push_back('{cas_enc::vfft4(30, 28, 31, 0, 1, 1)});

    // Each register of the pair against a write of each kind
    cases.push_back('{cas_enc::vfft4(10, 2, 4, 0, 0, 1), cas_enc::v1("VMOV", 10, 3, 0)});
    cases.push_back('{cas_enc::vfft4(10, 2, 4, 1, 0, 1), cas_enc::v1("VADD", 11, 3, 4)});
    cases.push_back('{cas_enc::m_imm("VLD", 10, 1, 0), cas_enc::vfft4(10, 2, 4, 0, 1, 2)});
    cases.push_back('{cas_enc::m_imm("LW", 20, 4, 0), cas_enc::m_imm("VLD", 11, 1, 0),
                    cas_enc::vfft4(10, 2, 4, 1, 1, 3)});
    cases.push_back('{cas_enc::vfft4(10, 2, 4, 0, 0, 0), cas_enc::v1("VUNPK8", 11, 3, 0)});
    foreach (cases[index]) begin
      illegal_case(prog, cases[index]);
      illegal_count++;
    end

    // Neighbours that are legal: every source written or stored beside it
    prog.add(cas_enc::vfft4(10, 2, 4, 0, 0, 2));
    prog.add(cas_enc::v1("VMOV", 2, 10, 0));
    prog.add(cas_enc::m_imm("VLD", 3, 1, 0));
    prog.add(cas_enc::m_imm("VLD", 5, 4, 0));
    prog.stop();
    prog.add(cas_enc::vfft4(30, 30, 30, 1, 1, 1));
    prog.add(cas_enc::v1("VMOV", 29, 31, 0));
    prog.add(cas_enc::m_imm("VST", 30, 1, 1));
    prog.add(cas_enc::m_imm("VST", 31, 4, 1));
    prog.stop();
    finish(prog);
    env.run_and_compare(prog);
    env.expect_equal("ILLEGAL traps", env.sb.cause_count.exists(int'(cas_pkg::CAUSE_ILLEGAL)
                     ) ? env.sb.cause_count[int'(cas_pkg::CAUSE_ILLEGAL)] : 0, illegal_count);
  endtask

  // --------------------------------------------------------------------------
  // Every half, direction and shift on full-scale operands
  // --------------------------------------------------------------------------
  task automatic vfft4_forms();
    cas_prog prog = frame();
    random_vectors();
    prime(prog);
    prog.li(20, 32'h0000_005A);
    prog.one(cas_enc::pmov(1, 20));
    prog.li(20, 32'h0000_00F0);
    prog.one(cas_enc::pmov(2, 20));
    for (int round = 0; round < 3; round++) begin
      // Round 0 keeps the random lanes, round 1 saturates them to full scale
      // and round 2 moves one part a little below full scale
      if (round == 1) begin
        for (int index = 0; index < 8; index += 2) begin
          prog.add(cas_enc::v0("VSHLS", index, index, 0, 15));
          prog.add(cas_enc::v1("VSHLS", index + 1, index + 1, 0, 15));
          prog.stop();
        end
      end
      if (round == 2) begin
        prog.li(20, 32'(-5));
        prog.one(cas_enc::v0("VBCAST", 9, 20, 0));
        prog.one(cas_enc::v1("VADDS", 1, 1, 9));
        prog.one(cas_enc::v1("VSUBS", 6, 6, 9));
      end
      for (int form = 0; form < 16; form++) begin
        int half = form % 2;
        int inverse = (form / 2) % 2;
        int shift = form / 4;
        prog.one(cas_enc::vfft4(10 + 2 * (form % 10), 2 * (form % 4), 2 * ((form + round) % 4), half,
                                inverse, shift, (form + round) % 3));
        if (form % 4 == 3) clear_sticky(prog);
      end
    end
    finish(prog);
    env.run_and_compare(prog);
  endtask

  // --------------------------------------------------------------------------
  // Interrupts between the two halves
  // --------------------------------------------------------------------------
  // Line 2 stays high and the handler masks its source, so every pattern
  // re-enables it and takes one entry a few bundles after the write. The
  // entry moves along a chain of butterflies and twiddle products, and every
  // second chain holds a misaligned load.
  task automatic vfft4_irq();
    cas_prog prog;
    logic [31:0] chain_bundles[$];
    int hits = 0;
    int patterns = 0;
    enable     = '0;
    prio[2]    = 3;
    actions[2] = ACT_MASK;
    random_vectors();
    prog = irq_frame();
    prime(prog);
    prog.li(10, 32'h2002);
    prog.li(1, STORE_AREA);
    prog.li(20, 32'h0000_00C3);
    prog.one(cas_enc::pmov(3, 20));
    for (int first_step = 0; first_step < 8; first_step++) begin
      for (int kind = 0; kind < 2; kind++) begin
        logic [24:0] lines = '0;
        lines[2] = 1;
        patterns++;
        prog.one(cas_enc::u("MOVI", R_SKIP, 4));
        write_enable(prog, lines);
        for (int index = 0; index < 10; index++) begin
          int step = (first_step + index) % 4;
          if (kind == 1 && index == 1 + first_step % 3) prog.one(cas_enc::m_imm("LW", 21, 10, 0));
          chain_bundles.push_back(prog.here());
          case (step)
            0: prog.add(cas_enc::vfft4(12, 2, 4, 0, kind, 2, 3 * (index % 2)));
            1: prog.add(cas_enc::vfft4(14, 2, 4, 1, kind, 2));
            2: prog.add(cas_enc::v0("VCMULR", 13, 13, 6, 15));
            default: prog.add(cas_enc::vfft4(2, 12, 14, index % 2, kind, 3, 3));
          endcase
          if (step == 1) prog.add(cas_enc::m_imm("VST", 12, 1, 1));
          prog.stop();
        end
        busy_loop(prog, 20, $sformatf("cool_%0d_%0d", first_step, kind));
      end
    end
    start(prog);
    env.set_line(2, 1);
    run_to_end(prog, 200000);
    env.set_line(2, 0);
    foreach (env.sb.irq_log[index]) begin
      foreach (chain_bundles[at]) if (env.sb.irq_log[index].pc == chain_bundles[at]) hits++;
    end
    $display("vfft4_irq: %0d entries, %0d replaced a chain bundle", env.sb.irq_log.size(), hits);
    env.expect_equal("entries, one a pattern", env.sb.irq_log.size(), patterns);
    env.checks++;
    if (hits < patterns / 2)
      env.error("vfft4_irq: fewer than half of the entries replaced a chain bundle");
    expect_causes('{4});
  endtask

  // --------------------------------------------------------------------------
  // Random programs with VFFT4
  // --------------------------------------------------------------------------
  task automatic vfft4_random();
    gen.fft_share      = 25;
    gen.fft_edge_share = 6;
    random_program(400);
  endtask

  task automatic vfft4_random_irq();
    gen.fft_share      = 20;
    gen.fft_edge_share = 5;
    random_irq(400);
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      "vfft4_worst": vfft4_worst();
      "vfft4_halves": vfft4_halves();
      "vfft4_extremes": vfft4_extremes();
      "vfft4_sticky": vfft4_sticky();
      "vfft4_masks": vfft4_masks();
      "vfft4_hazards": vfft4_hazards();
      "vfft4_illegal": vfft4_illegal();
      "vfft4_forms": vfft4_forms();
      "vfft4_irq": vfft4_irq();
      "vfft4_random": vfft4_random();
      "vfft4_random_irq": vfft4_random_irq();
      default: super.run_test(name, known);
    endcase
  endtask
endclass

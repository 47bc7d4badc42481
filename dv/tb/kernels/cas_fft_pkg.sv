// ============================================================================
// cas_fft_pkg.sv : 128-point FFT kernels, cases and checks
// ============================================================================
`timescale 1ns / 1ps

package cas_fft_pkg;
  import cas_isa_pkg::*;
  import cas_kernel_pkg::*;

  // --------------------------------------------------------------------------
  // DTCM layout
  // --------------------------------------------------------------------------
  localparam logic [31:0] TIME_BASE     = 32'h0000_0100;
  localparam logic [31:0] DATA_BASE     = 32'h0000_1000;
  localparam logic [31:0] FORWARD_TABLE = 32'h0000_1810;
  localparam logic [31:0] INVERSE_TABLE = 32'h0000_1C30;
  localparam logic [31:0] INDEX_TABLE   = 32'h0000_2000;
  localparam logic [31:0] AREA_END      = 32'h0000_2100;

  localparam int SIZE        = 128;
  localparam int TOTAL_SHIFT = 8;

  // Twiddle vectors of a table
  localparam int STAGE1_VECTORS = 0;
  localparam int STAGE2_VECTORS = 24;
  localparam int STAGE3_VECTORS = 30;

  // Error modulus against the floating-point FFT, in LSB of the output
  localparam real ERROR_BOUND      = 7.1;
  localparam real ROUND_TRIP_BOUND = 10.7;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  localparam int R_LOAD        = 1;
  localparam int R_STORE       = 2;
  localparam int R_TWIDDLE     = 3;
  localparam int R_TWIDDLE_TWO = 4;
  localparam int R_LOAD_TWO    = 5;
  localparam int R_STORE_TWO   = 6;
  localparam int R_TIME        = 10;  // r10, r11
  localparam int R_ADDR        = 12;

  // Stages 1 and 2
  localparam int V_PAIR_A    = 0;   // three pairs, x0 and x1, then y2 and y3
  localparam int V_PAIR_B    = 6;   // two pairs, x2 and x3
  localparam int V_PAIR_Y    = 10;  // two pairs, y0 and y1
  localparam int V_TWIDDLE_1 = 14;  // two sets of three
  localparam int V_TWIDDLE_2 = 20;  // six, both halves of stage 2

  // Stages 3 and 4
  localparam int V_BLOCKS    = 0;   // first a, first b, second a, second b
  localparam int V_INPUT     = 4;   // x0 to x3 after the interleave
  localparam int V_OUT_01    = 8;
  localparam int V_OUT_23    = 10;  // two pairs
  localparam int V_TWIDDLE_3 = 14;
  localparam int V_RESULT    = 20;  // two pairs
  localparam int V_RADIX2    = 24;  // even registers 24 to 30, odd partners held at zero

  localparam int FIRST_BUNDLE = 7;

  // --------------------------------------------------------------------------
  // Output order
  // --------------------------------------------------------------------------
  // Bin held by output word p. Each chunk of 16 words holds two blocks of
  // eight, and the last two stages leave their outputs in register order.
  function automatic int bin_at_position(int position);
    int chunk = position / 16;
    int quarter = (position % 16) / 4;
    int element = position % 4;
    int block = 2 * chunk + element / 2;
    int m3 = 2 * (quarter / 2) + element % 2;
    int m4 = quarter % 2;
    return block / 4 + 4 * (block % 4) + 16 * m3 + 64 * m4;
  endfunction

  // --------------------------------------------------------------------------
  // Test transforms
  // --------------------------------------------------------------------------
  class cas_fft_transform;
    bit inverse;
    bit chained;
    int tone_bin;
    int sticky;
    int x_real[$];
    int x_imag[$];
    int y_real[$];
    int y_imag[$];
  endclass

  // Reads a case file of the fixed-point model. Returns an empty string or
  // the reason the file was refused.
  function automatic string read_transforms(string path, output cas_fft_transform transforms[$]);
    int               handle;
    string            line;
    string            direction;
    string            source;
    int               tone_bin;
    int               sticky;
    int               real_part;
    int               imag_part;
    bit               ended = 0;
    cas_fft_transform entry = null;
    transforms.delete();
    handle = $fopen(path, "r");
    if (handle == 0) return $sformatf("cannot open %s", path);
    while (!ended && next_line(handle, line)) begin
      if (line.substr(0, 1) == "x " && entry != null &&
          $sscanf(line, "x %d %d", real_part, imag_part) == 2) begin
        entry.x_real.push_back(real_part);
        entry.x_imag.push_back(imag_part);
      end else if (line.substr(0, 1) == "y " && entry != null &&
                   $sscanf(line, "y %d %d", real_part, imag_part) == 2) begin
        entry.y_real.push_back(real_part);
        entry.y_imag.push_back(imag_part);
      end else if ($sscanf(
                       line, "transform %s %s %d %d", direction, source, tone_bin, sticky
                   ) == 4 && direction inside {"forward", "inverse"} &&
                   source inside {"given", "chained"}) begin
        entry          = new();
        entry.inverse  = direction == "inverse";
        entry.chained  = source == "chained";
        entry.tone_bin = tone_bin;
        entry.sticky   = sticky;
        transforms.push_back(entry);
      end else if (line.substr(0, 2) == "end") begin
        ended = 1;
      end else begin
        $fclose(handle);
        return $sformatf("unparsed line in %s: %s", path, line);
      end
    end
    $fclose(handle);
    if (!ended) return $sformatf("%s has no end line", path);
    if (transforms.size() == 0) return $sformatf("no transform in %s", path);
    foreach (transforms[index]) begin
      cas_fft_transform item = transforms[index];
      if (item.x_real.size() != (item.chained ? 0 : SIZE) || item.y_real.size() != SIZE ||
          (item.chained && index == 0)) begin
        return $sformatf("%s: transform %0d has inconsistent sizes", path, index);
      end
    end
    return "";
  endfunction

  function automatic logic [31:0] pack(int real_part, int imag_part);
    return {16'(imag_part), 16'(real_part)};
  endfunction

  // --------------------------------------------------------------------------
  // Slot schedule
  // --------------------------------------------------------------------------
  typedef struct {
    int          bundle;
    bit          store;
    int          vreg;
    int          pointer;
    logic [31:0] address;
  } access_t;

  // Syllables placed by bundle. Every load and store post-increments its
  // pointer to the pointer's next address, which is filled in at the end.
  class cas_fft_schedule;
    logic    [31:0] scalar  [int];
    logic    [31:0] vector0 [int];
    logic    [31:0] vector1 [int];
    access_t        accesses[$];
    int             last;
    string          problems[$];

    function new();
      last = 0;
    endfunction

    function void note(int bundle);
      if (bundle > last) last = bundle;
    endfunction

    function void s(int bundle, logic [31:0] word);
      if (scalar.exists(bundle)) problems.push_back($sformatf("bundle %0d: S used twice", bundle));
      scalar[bundle] = word;
      note(bundle);
    endfunction

    function void v0(int bundle, logic [31:0] word);
      if (vector0.exists(bundle)) begin
        problems.push_back($sformatf("bundle %0d: V0 used twice", bundle));
      end
      vector0[bundle] = word;
      note(bundle);
    endfunction

    function void v1(int bundle, logic [31:0] word);
      if (vector1.exists(bundle)) begin
        problems.push_back($sformatf("bundle %0d: V1 used twice", bundle));
      end
      vector1[bundle] = word;
      note(bundle);
    endfunction

    function void ls(int bundle, bit store, int vreg, int pointer, logic [31:0] address);
      access_t access;
      access.bundle  = bundle;
      access.store   = store;
      access.vreg    = vreg;
      access.pointer = pointer;
      access.address = address;
      accesses.push_back(access);
      note(bundle);
    endfunction

    // Banks of a 16-byte access, a bit each
    static function logic [7:0] banks(logic [31:0] address);
      logic [7:0] used = '0;
      used[address[5:3]]         = 1'b1;
      used[3'(address[5:3] + 1)] = 1'b1;
      return used;
    endfunction

    // Bank mask of the accesses already placed in a bundle
    function logic [7:0] busy_banks(int bundle);
      logic [7:0] used = '0;
      foreach (accesses[index]) begin
        if (accesses[index].bundle == bundle) used |= banks(accesses[index].address);
      end
      return used;
    endfunction

    // Post-increments, slot and bank rules, and the pointers' first addresses
    function void resolve(output int increments[$], output logic [31:0] first[int]);
      int per_bundle[int];
      increments.delete();
      first.delete();
      foreach (accesses[index]) begin
        access_t access = accesses[index];
        int next = -1;
        if (access.bundle < FIRST_BUNDLE) begin
          problems.push_back($sformatf("bundle %0d: access before the pointer setup",
                                       access.bundle));
        end
        foreach (accesses[other]) begin
          access_t later = accesses[other];
          if (later.pointer == access.pointer && later.bundle > access.bundle &&
              (next < 0 || later.bundle < accesses[next].bundle)) begin
            next = other;
          end
          if (other != index && later.bundle == access.bundle) begin
            if (later.pointer == access.pointer) begin
              problems.push_back($sformatf(
                                 "bundle %0d: two accesses on r%0d", access.bundle, access.pointer));
            end
            if (other > index && (banks(later.address) & banks(access.address)) != 0) begin
              problems.push_back($sformatf(
                                 "bundle %0d: %08h and %08h share a bank", access.bundle,
                                 access.address, later.address));
            end
          end
        end
        if (next < 0) begin
          increments.push_back(0);
        end else begin
          int step = int'(accesses[next].address) - int'(access.address);
          if (step % 16 != 0 || step / 16 < -64 || step / 16 > 63) begin
            problems.push_back($sformatf("bundle %0d: step %0d of r%0d does not fit imm7",
                                         access.bundle, step, access.pointer));
          end
          increments.push_back(step / 16);
        end
        if (!first.exists(access.pointer) || access.bundle < per_bundle[access.pointer]) begin
          first[access.pointer]      = access.address;
          per_bundle[access.pointer] = access.bundle;
        end
      end
      foreach (accesses[index]) begin
        int count = 0;
        foreach (accesses[other]) count += accesses[other].bundle == accesses[index].bundle;
        if (count > 2) begin
          problems.push_back($sformatf("bundle %0d: %0d load-store syllables",
                                       accesses[index].bundle, count));
        end
      end
    endfunction

    // Bundles 0 to last, pointer setup in the scalar slot of the first ones
    function void emit(cas_prog prog);
      int          increments[$];
      logic [31:0] first     [int];
      int          setup = 0;
      resolve(increments, first);
      foreach (first[pointer]) begin
        if (setup >= FIRST_BUNDLE - 1) problems.push_back("too many pointers to set up");
        s(setup, cas_enc::u("MOVI", pointer, int'(first[pointer])));
        setup++;
      end
      for (int bundle = 0; bundle <= last; bundle++) begin
        bit empty = 1;
        if (scalar.exists(bundle)) begin
          prog.add(scalar[bundle]);
          empty = 0;
        end
        // Loads ahead of stores, so that LS0 takes the load
        foreach (accesses[index]) begin
          access_t access = accesses[index];
          if (access.bundle != bundle || access.store) continue;
          prog.add(cas_enc::m_imm("VLD", access.vreg, access.pointer, increments[index]));
          empty = 0;
        end
        foreach (accesses[index]) begin
          access_t access = accesses[index];
          if (access.bundle != bundle || !access.store) continue;
          prog.add(cas_enc::m_imm("VST", access.vreg, access.pointer, increments[index]));
          empty = 0;
        end
        if (vector0.exists(bundle)) begin
          prog.add(vector0[bundle]);
          empty = 0;
        end
        if (vector1.exists(bundle)) begin
          prog.add(vector1[bundle]);
          empty = 0;
        end
        if (empty) prog.add(cas_enc::nop());
        prog.stop();
      end
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Kernel program
  // --------------------------------------------------------------------------
  function automatic logic [31:0] butterfly(int vd, int va, int vb, int half, bit inverse,
                                            int shift);
    return cas_enc::v0("VFFT4", vd, va, vb, {half[0], inverse, 2'(shift)});
  endfunction

  function automatic logic [31:0] twiddle(int vd, int va, int vb);
    return cas_enc::v0("VCMULR", vd, va, vb, 15);
  endfunction

  // A twiddle vector that no access of the bundle shares a bank with
  function automatic int free_vector(cas_fft_schedule plan, int bundle, logic [31:0] table_base,
                                     int candidates[$]);
    foreach (candidates[index]) begin
      logic [31:0] address = table_base + 32'(16 * candidates[index]);
      if ((plan.busy_banks(bundle) & cas_fft_schedule::banks(address)) == 0) return index;
    end
    return -1;
  endfunction

  // Radix-4 stage over lane-parallel groups: loads, two VFFT4, three VCMULR
  // and stores with the given period. Returns the bundle after the last store.
  function automatic int radix4_stage(cas_fft_schedule plan, int start, int period, bit inverse,
                                      int shift, int stage);
    int done = start;
    for (int group = 0; group < 8; group++) begin
      int          t = start + period * group;
      int          pair_a = V_PAIR_A + 2 * (group % 3);
      int          pair_b = V_PAIR_B + 2 * (group % 2);
      int          pair_y = V_PAIR_Y + 2 * (group % 2);
      int          twiddles[3];
      int          stride;
      logic [31:0] base;
      if (stage == 1) begin
        base   = DATA_BASE + 32'(16 * group);
        stride = 128;
        foreach (twiddles[m]) twiddles[m] = V_TWIDDLE_1 + 3 * (group % 2) + m;
      end else begin
        base   = DATA_BASE + 32'(128 * (group / 2) + 16 * (group % 2));
        stride = 32;
        foreach (twiddles[m]) twiddles[m] = V_TWIDDLE_2 + 3 * (group % 2) + m;
      end

      // Inputs
      plan.ls(t, 0, pair_a, R_LOAD, base);
      plan.ls(t + 1, 0, pair_a + 1, R_LOAD, base + 32'(stride));
      plan.ls(t + 2, 0, pair_b, R_LOAD, base + 32'(2 * stride));
      plan.ls(t + 3, 0, pair_b + 1, R_LOAD, base + 32'(3 * stride));

      // Butterflies and twiddles
      plan.v0(t + 7, butterfly(pair_y, pair_a, pair_b, 0, inverse, shift));
      plan.v0(t + 8, butterfly(pair_a, pair_a, pair_b, 1, inverse, shift));
      plan.v0(t + 9, twiddle(pair_y + 1, pair_y + 1, twiddles[0]));
      plan.v0(t + 10, twiddle(pair_a, pair_a, twiddles[1]));
      plan.v0(t + 11, twiddle(pair_a + 1, pair_a + 1, twiddles[2]));

      // Outputs. In stage 2 a group's stores fall in the load bundles of the
      // group two later, one bundle late, so each store meets a load of the
      // other bank pair.
      for (int m = 0; m < 4; m++) begin
        int vreg = m == 0 ? pair_y : m == 1 ? pair_y + 1 : m == 2 ? pair_a : pair_a + 1;
        int bundle = stage == 1 ? t + 12 + m : t + 11 + m;
        plan.ls(bundle, 1, vreg, R_STORE, base + 32'(m * stride));
        if (bundle + 1 > done) done = bundle + 1;
      end
    end
    return done;
  endfunction

  // Stages 3 and 4 on chunks of two blocks of eight. Returns the bundle
  // after the last store.
  function automatic int last_stages(cas_fft_schedule plan, int start, bit inverse);
    int done = start;
    for (int chunk = 0; chunk < 8; chunk++) begin
      int          t = start + 8 * chunk;
      int          pair_23 = V_OUT_23 + 2 * (chunk % 2);
      logic [31:0] base = DATA_BASE + 32'(64 * chunk);

      // Two blocks
      plan.ls(t, 0, V_BLOCKS, R_LOAD, base);
      plan.ls(t, 0, V_BLOCKS + 1, R_LOAD_TWO, base + 32'd16);
      plan.ls(t + 1, 0, V_BLOCKS + 2, R_LOAD, base + 32'd32);
      plan.ls(t + 1, 0, V_BLOCKS + 3, R_LOAD_TWO, base + 32'd48);

      // Lane-parallel inputs of four radix-4 butterflies
      plan.v1(t + 5, cas_enc::v1("VCILV", V_INPUT, V_BLOCKS, V_BLOCKS + 2, 0));
      plan.v1(t + 6, cas_enc::v1("VCILV", V_INPUT + 1, V_BLOCKS, V_BLOCKS + 2, 1));
      plan.v1(t + 7, cas_enc::v1("VCILV", V_INPUT + 2, V_BLOCKS + 1, V_BLOCKS + 3, 0));
      plan.v1(t + 8, cas_enc::v1("VCILV", V_INPUT + 3, V_BLOCKS + 1, V_BLOCKS + 3, 1));

      // Stage 3
      plan.v0(t + 10, butterfly(V_OUT_01, V_INPUT, V_INPUT + 2, 0, inverse, 2));
      plan.v0(t + 11, butterfly(pair_23, V_INPUT, V_INPUT + 2, 1, inverse, 2));
      plan.v0(t + 12, twiddle(V_OUT_01 + 1, V_OUT_01 + 1, V_TWIDDLE_3));
      plan.v0(t + 13, twiddle(pair_23, pair_23, V_TWIDDLE_3 + 1));
      plan.v0(t + 14, twiddle(pair_23 + 1, pair_23 + 1, V_TWIDDLE_3 + 2));

      // Radix-2 pairs beside their zero partners
      plan.v1(t + 17, cas_enc::v1("VCILV", V_RADIX2, V_OUT_01, V_OUT_01 + 1, 0));
      plan.v1(t + 18, cas_enc::v1("VCILV", V_RADIX2 + 2, V_OUT_01, V_OUT_01 + 1, 1));
      plan.v1(t + 19, cas_enc::v1("VCILV", V_RADIX2 + 4, pair_23, pair_23 + 1, 0));
      plan.v1(t + 20, cas_enc::v1("VCILV", V_RADIX2 + 6, pair_23, pair_23 + 1, 1));

      // Stage 4
      plan.v0(t + 23, butterfly(V_RESULT, V_RADIX2, V_RADIX2 + 2, 0, inverse, 1));
      plan.v0(t + 24, butterfly(V_RESULT + 2, V_RADIX2 + 4, V_RADIX2 + 6, 0, inverse, 1));

      // Outputs in register order
      plan.ls(t + 26, 1, V_RESULT, R_STORE, base);
      plan.ls(t + 26, 1, V_RESULT + 1, R_STORE_TWO, base + 32'd16);
      plan.ls(t + 27, 1, V_RESULT + 2, R_STORE, base + 32'd32);
      plan.ls(t + 27, 1, V_RESULT + 3, R_STORE_TWO, base + 32'd48);
      done = t + 28;
    end
    return done;
  endfunction

  // The whole transform. Returns the program, or null with the reason in
  // problem.
  function automatic cas_prog kernel_program(bit inverse, output string problem);
    cas_prog         prog = new();
    cas_fft_schedule plan = new();
    logic     [31:0] table_base = inverse ? INVERSE_TABLE : FORWARD_TABLE;
    int              stage2_start;
    int              stage3_start;
    int              pending[$];
    int              bundle;

    // Zero partners of the radix-2 stage
    for (int index = 1; index < 4; index++) begin
      plan.v1(index - 1, cas_enc::vmovi(1, V_RADIX2 + 2 * index + 1, 0));
    end

    // Stage 1 with its twiddles, which load the stage-2 twiddles in spare slots
    stage2_start = radix4_stage(plan, FIRST_BUNDLE, 6, inverse, 3, 1);
    for (int index = 0; index < 6; index++) pending.push_back(STAGE2_VECTORS + index);
    for (int group = 0; group < 8; group++) begin
      int t = FIRST_BUNDLE + 6 * group;
      int base = STAGE1_VECTORS + 3 * group;
      plan.ls(t + 4, 0, V_TWIDDLE_1 + 3 * (group % 2), R_TWIDDLE, table_base + 32'(16 * base));
      plan.ls(t + 4, 0, V_TWIDDLE_1 + 3 * (group % 2) + 1, R_TWIDDLE_TWO,
              table_base + 32'(16 * (base + 1)));
      plan.ls(t + 5, 0, V_TWIDDLE_1 + 3 * (group % 2) + 2, R_TWIDDLE,
              table_base + 32'(16 * (base + 2)));
      if (pending.size() > 0) begin
        int pick = free_vector(plan, t + 5, table_base, pending);
        if (pick >= 0) begin
          plan.ls(t + 5, 0, V_TWIDDLE_2 + pending[pick] - STAGE2_VECTORS, R_TWIDDLE_TWO,
                  table_base + 32'(16 * pending[pick]));
          pending.delete(pick);
        end
      end
    end
    if (pending.size() > 0) begin
      problem = $sformatf("%0d stage-2 twiddle vectors found no free slot", pending.size());
      return null;
    end

    // Stage 2, which loads the stage-3 twiddles in spare slots
    stage3_start = radix4_stage(plan, stage2_start, 5, inverse, 2, 2);
    for (int index = 0; index < 3; index++) pending.push_back(STAGE3_VECTORS + index);
    for (bundle = stage2_start; bundle < stage3_start && pending.size() > 0; bundle++) begin
      int count = 0;
      foreach (plan.accesses[index]) count += plan.accesses[index].bundle == bundle;
      if (count < 2) begin
        int pick = free_vector(plan, bundle, table_base, pending);
        if (pick >= 0) begin
          plan.ls(bundle, 0, V_TWIDDLE_3 + pending[pick] - STAGE3_VECTORS, R_TWIDDLE,
                  table_base + 32'(16 * pending[pick]));
          pending.delete(pick);
        end
      end
    end
    if (pending.size() > 0) begin
      problem = $sformatf("%0d stage-3 twiddle vectors found no free slot", pending.size());
      return null;
    end

    // The last stage-2 twiddle register becomes a zero partner
    plan.v1(stage3_start, cas_enc::vmovi(1, V_RADIX2 + 1, 0));
    void'(last_stages(plan, stage3_start, inverse));

    // Cycle stamps around the transform
    prog.one(cas_enc::csrr(R_TIME, cas_pkg::CSR_CYCLE));
    plan.emit(prog);
    prog.one(cas_enc::csrr(R_TIME + 1, cas_pkg::CSR_CYCLE));
    prog.li(R_ADDR, TIME_BASE);
    prog.one(cas_enc::m_imm("SD", R_TIME, R_ADDR, 0));
    end_program(prog);
    if (plan.problems.size() > 0) begin
      problem = plan.problems[0];
      return null;
    end
    problem = "";
    return prog;
  endfunction
endpackage

// ============================================================================
// cas_fft_kernel.svh : 128-point FFT kernels on the top level
// ============================================================================
import cas_fft_pkg::*;

localparam int    RUN_CYCLES = 20_000;
localparam string CASES      = "dv/cases/fft/";

// ----------------------------------------------------------------------------
// Floating-point reference
// ----------------------------------------------------------------------------
real cosine[SIZE];
real sine  [SIZE];

initial begin
  foreach (cosine[index]) begin
    cosine[index] = $cos(2.0 * 3.14159265358979323846 * index / SIZE);
    sine[index]   = $sin(2.0 * 3.14159265358979323846 * index / SIZE);
  end
end

// Bin k of the DFT of the input, scaled by 2^-8, with exp(-j...) forward
// and exp(+j...) inverse
function automatic void reference(int in_real[$], int in_imag[$], bit inverse, int bin,
                                  output real out_real, output real out_imag);
  real sign = inverse ? 1.0 : -1.0;
  out_real = 0.0;
  out_imag = 0.0;
  for (int n = 0; n < SIZE; n++) begin
    int  turn = (n * bin) % SIZE;
    real c = cosine[turn];
    real s = sign * sine[turn];
    out_real += in_real[n] * c - in_imag[n] * s;
    out_imag += in_real[n] * s + in_imag[n] * c;
  end
  out_real /= real'(1 << TOTAL_SHIFT);
  out_imag /= real'(1 << TOTAL_SHIFT);
endfunction

function automatic real modulus(real real_part, real imag_part);
  return $sqrt(real_part * real_part + imag_part * imag_part);
endfunction

// ----------------------------------------------------------------------------
// One transform
// ----------------------------------------------------------------------------
cas_prog programs  [2];
int      bins_real [$];  // last output in bin order
int      bins_imag [$];
int      start_real[$];  // input of the last given forward transform
int      start_imag[$];
bit      after_forward;
longint  cycle_sum [2];
int      cycle_runs[2];

task automatic run_transform(string name, cas_fft_transform item);
  int          in_real  [$];
  int          in_imag  [$];
  int          out_real [SIZE];
  int          out_imag [SIZE];
  logic [31:0] words    [$];
  logic [31:0] entries  [$];
  logic [31:0] stamps   [$];
  logic [31:0] sticky;
  bit          reached;
  int          wrong = 0;
  int          wrong_entries = 0;
  real         worst = 0.0;
  real         trip_worst = 0.0;
  string       trip_text = "";
  real         peak = -1.0;
  int          peak_bin = -1;
  longint      cycles;

  env.block_reset();
  load_image({CASES, "tables.hex"});
  if (item.chained) begin
    in_real = bins_real;
    in_imag = bins_imag;
  end else begin
    in_real = item.x_real;
    in_imag = item.x_imag;
  end
  words.delete();
  foreach (in_real[index]) words.push_back(pack(in_real[index], in_imag[index]));
  env.load_data(DATA_BASE, words);

  run_program(name, programs[item.inverse], RUN_CYCLES, reached);
  if (!reached) return;

  // Output against the fixed-point model
  env.host.read_words(DATA_BASE, SIZE, words);
  foreach (words[position]) begin
    out_real[position] = int'($signed(words[position][15:0]));
    out_imag[position] = int'($signed(words[position][31:16]));
    env.checks++;
    if (out_real[position] != item.y_real[position] ||
        out_imag[position] != item.y_imag[position]) begin
      wrong++;
      if (wrong <= 4) begin
        env.error($sformatf("%s: word %0d read (%0d, %0d), fixed-point model (%0d, %0d)", name,
                            position, out_real[position], out_imag[position],
                            item.y_real[position], item.y_imag[position]));
      end
    end
  end

  // Index table, read back after the run
  env.host.read_words(INDEX_TABLE, SIZE / 2, entries);
  foreach (entries[index]) begin
    for (int half = 0; half < 2; half++) begin
      int bin = 2 * index + half;
      int position = int'(entries[index][16*half+:16]);
      env.checks++;
      if (position >= SIZE || bin_at_position(position) != bin) begin
        wrong_entries++;
        if (wrong_entries <= 4) begin
          env.error($sformatf("%s: index table entry %0d is %0d", name, bin, position));
        end
      end
    end
  end

  // Every bin against the floating-point DFT, and the tone's peak
  bins_real.delete();
  bins_imag.delete();
  for (int bin = 0; bin < SIZE; bin++) begin
    bins_real.push_back(0);
    bins_imag.push_back(0);
  end
  for (int position = 0; position < SIZE; position++) begin
    int  bin = bin_at_position(position);
    real ref_real;
    real ref_imag;
    real error;
    real size;
    reference(in_real, in_imag, item.inverse, bin, ref_real, ref_imag);
    error = modulus(out_real[position] - ref_real, out_imag[position] - ref_imag);
    if (error > worst) worst = error;
    size = modulus(out_real[position], out_imag[position]);
    if (size > peak) begin
      peak     = size;
      peak_bin = bin;
    end
    bins_real[bin] = out_real[position];
    bins_imag[bin] = out_imag[position];
  end
  env.checks++;
  if (worst > ERROR_BOUND) begin
    env.error($sformatf("%s: error %0.3f LSB against the floating-point FFT, bound %0.1f",
                        name, worst, ERROR_BOUND));
  end
  if (item.tone_bin >= 0) begin
    env.checks++;
    if (peak_bin != item.tone_bin) begin
      env.error($sformatf("%s: the tone of bin %0d peaks in bin %0d", name, item.tone_bin,
                          peak_bin));
    end
  end

  // Inverse of the forward transform, against the first input
  if (item.chained && item.inverse && after_forward) begin
    for (int index = 0; index < SIZE; index++) begin
      real scale = real'(1 << (2 * TOTAL_SHIFT - 7));
      real error = modulus(bins_real[index] - start_real[index] / scale,
                           bins_imag[index] - start_imag[index] / scale);
      if (error > trip_worst) trip_worst = error;
    end
    trip_text = $sformatf(", round trip %0.3f LSB", trip_worst);
    env.checks++;
    if (trip_worst > ROUND_TRIP_BOUND) begin
      env.error($sformatf("%s: round trip error %0.3f LSB, bound %0.1f", name, trip_worst,
                          ROUND_TRIP_BOUND));
    end
  end
  if (!item.chained && !item.inverse) begin
    start_real = in_real;
    start_imag = in_imag;
  end
  after_forward = !item.inverse;

  env.reg_read(3, int'(cas_pkg::CSR_STICKY), 0, sticky);
  env.checks++;
  if (sticky !== 32'(item.sticky)) begin
    env.error($sformatf("%s: STICKY %0h, fixed-point model %0h", name, sticky, item.sticky));
  end

  // Cycles between the two CYCLE reads, stalls included
  env.host.read_words(TIME_BASE, 2, stamps);
  cycles = longint'(stamps[1] - stamps[0]);
  cycle_sum[item.inverse] += cycles;
  cycle_runs[item.inverse]++;

  // With no other DTCM requester the schedule of ISA section 10.4 never stalls
  if (!under_load) begin
    env.checks++;
    if (cycles != longint'(programs[item.inverse].bundles - 4)) begin
      env.error($sformatf("%s: %0d cycles for %0d bundles, target no stall", name, cycles,
                          programs[item.inverse].bundles - 4));
    end
  end
  $display("%s: %0d of %0d words match, error %0.3f LSB%s, peak in bin %0d, STICKY %0h, %0d cycles, %0d cycles from RESUME to the halt",
           name, SIZE - wrong, SIZE, worst, trip_text, peak_bin, sticky, cycles,
           env.run_cycles);

  // Registers and the kernel's DTCM area against the ISA model
  env.compare_state(32'h0, AREA_END);
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
task automatic run(int seed, output string title);
  string            set;
  string            reason;
  cas_fft_transform transforms[$];
  if (!$value$plusargs("cases=%s", set)) set = "random";
  title = {"FFT kernel, ", set, " cases"};
  start_load(seed);
  announce("FFT kernel", {set, " cases"});

  for (int inverse = 0; inverse < 2; inverse++) begin
    programs[inverse] = kernel_program(inverse[0], reason);
    if (programs[inverse] == null) fail($sformatf("kernel program: %s", reason));
  end
  $display("FFT kernel: %0d bundles a transform from CYCLE read to CYCLE read",
           programs[0].bundles - 4);

  reason = read_transforms({CASES, set, ".txt"}, transforms);
  if (reason != "") fail(reason);
  after_forward = 0;
  foreach (transforms[index]) begin
    run_transform($sformatf("%s transform %0d (%s)", set, index,
                            transforms[index].inverse ? "inverse" : "forward"),
                  transforms[index]);
  end

  // Mean cycles, reported
  for (int inverse = 0; inverse < 2; inverse++) begin
    if (cycle_runs[inverse] > 0) begin
      automatic string direction = inverse ? "inverse" : "forward";
      automatic string load = under_load ? ", host load" : ", no load";
      $display("FFT kernel: %0.1f cycles a transform, %s%s, over %0d runs",
               real'(cycle_sum[inverse]) / cycle_runs[inverse], direction, load,
               cycle_runs[inverse]);
    end
  end
endtask

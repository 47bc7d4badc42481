// ============================================================================
// tb_fft_model.sv : FFT kernels on the ISA reference model
// ============================================================================
`timescale 1ns / 1ps

module tb_fft_model;
  import cas_isa_pkg::*;
  import cas_fft_pkg::*;

  localparam int    STEP_LIMIT = 20_000;
  localparam string CASES      = "dv/cases/fft/";

  int          errors = 0;
  int          checks = 0;
  logic [31:0] table_words[logic [31:0]];
  int          bins_real  [$];
  int          bins_imag  [$];

  // Address and word pairs of the table image
  function automatic string read_tables(string path);
    int          handle;
    string       line;
    logic [31:0] address;
    logic [31:0] word;
    handle = $fopen(path, "r");
    if (handle == 0) return $sformatf("cannot open %s", path);
    while (!$feof(
        handle
    )) begin
      line = "";
      void'($fgets(line, handle));
      if (line.len() < 8 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h %h", address, word) != 2) begin
        $fclose(handle);
        return $sformatf("unparsed line in %s: %s", path, line);
      end
      table_words[address] = word;
    end
    $fclose(handle);
    if (table_words.size() == 0) return $sformatf("no words in %s", path);
    return "";
  endfunction

  function automatic void run_transform(string name, cas_fft_transform item, cas_prog prog,
                                        bit build_m);
    cas_isa_model        model = new(build_m);
    cas_commit           rec;
    logic         [31:0] stop_pc = prog.addr_of("end");
    int                  bundles = 0;
    int                  wrong = 0;
    int                  in_real[$];
    int                  in_imag[$];
    model.load_program(prog);
    foreach (table_words[address]) model.set_dtcm_word(address, table_words[address]);
    in_real = item.chained ? bins_real : item.x_real;
    in_imag = item.chained ? bins_imag : item.x_imag;
    foreach (in_real[index]) begin
      model.set_dtcm_word(DATA_BASE + 32'(4 * index), pack(in_real[index], in_imag[index]));
    end
    while (model.pc != stop_pc && !model.stopped && bundles < STEP_LIMIT) begin
      rec = model.step();
      bundles++;
      if (rec != null && rec.trap) begin
        errors++;
        $display("[ERROR] %s: trap of cause %0d at %08h", name, rec.cause, rec.pc);
        return;
      end
    end
    if (model.pc != stop_pc) begin
      errors++;
      $display("[ERROR] %s: the model did not reach the end bundle in %0d bundles", name, bundles);
      return;
    end

    bins_real.delete();
    bins_imag.delete();
    for (int index = 0; index < SIZE; index++) begin
      bins_real.push_back(0);
      bins_imag.push_back(0);
    end
    for (int position = 0; position < SIZE; position++) begin
      logic [31:0] word = model.get_dtcm_word(DATA_BASE + 32'(4 * position));
      int real_part = int'($signed(word[15:0]));
      int imag_part = int'($signed(word[31:16]));
      checks++;
      if (real_part != item.y_real[position] || imag_part != item.y_imag[position]) begin
        wrong++;
        if (wrong <= 4) begin
          $display("[ERROR] %s: word %0d is (%0d, %0d), fixed-point model (%0d, %0d)", name,
                   position, real_part, imag_part, item.y_real[position], item.y_imag[position]);
        end
      end
      bins_real[bin_at_position(position)] = real_part;
      bins_imag[bin_at_position(position)] = imag_part;
    end
    checks++;
    if (wrong > 0 || model.sticky != 5'(item.sticky)) begin
      errors++;
      $display("[ERROR] %s: %0d words differ, STICKY %0h, fixed-point model %0h", name, wrong,
               model.sticky, item.sticky);
    end
    $display("%s: %0d of %0d words match, %0d bundles", name, SIZE - wrong, SIZE, bundles);
  endfunction

  initial begin
    string            sets      [$];
    string            list;
    string            build;
    string            reason;
    cas_fft_transform transforms[$];
    cas_prog          programs  [2];
    bit               build_m;
    if (!$value$plusargs("build=%s", build)) build = "m";
    if (!$value$plusargs("cases=%s", list)) list = "random";
    build_m = build != "n";
    begin
      automatic int start = 0;
      for (int index = 0; index <= list.len(); index++) begin
        if (index == list.len() || list[index] == ",") begin
          sets.push_back(list.substr(start, index - 1));
          start = index + 1;
        end
      end
    end
    $display("FFT kernels on the ISA model, build %s", build_m ? "M" : "N");
    reason = read_tables({CASES, "tables.hex"});
    for (int inverse = 0; inverse < 2 && reason == ""; inverse++) begin
      programs[inverse] = kernel_program(inverse[0], reason);
    end
    if (reason != "") begin
      $display("TEST FAILED: %s", reason);
      $finish;
    end
    foreach (sets[set]) begin
      reason = read_transforms({CASES, sets[set], ".txt"}, transforms);
      if (reason != "") begin
        $display("TEST FAILED: %s", reason);
        $finish;
      end
      foreach (transforms[index]) begin
        run_transform($sformatf("%s transform %0d", sets[set], index), transforms[index],
                      programs[transforms[index].inverse], build_m);
      end
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: FFT kernels on the ISA model, %0d checks", checks);
    end else begin
      $display("TEST FAILED: FFT kernels on the ISA model, %0d errors in %0d checks", errors,
               checks);
    end
    $finish;
  end
endmodule

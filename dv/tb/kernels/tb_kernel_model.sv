// ============================================================================
// tb_kernel_model.sv : firmware kernels on the ISA reference model
// ============================================================================
`timescale 1ns / 1ps

module tb_kernel_model;
  import cas_isa_pkg::*;

  int errors = 0;
  int checks = 0;
  bit build_m;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $finish;
  endfunction

  // Case sets of a comma-separated list
  function automatic void split_sets(string list, output string sets[$]);
    int start = 0;
    sets.delete();
    for (int index = 0; index <= list.len(); index++) begin
      if (index == list.len() || list[index] == ",") begin
        sets.push_back(list.substr(start, index - 1));
        start = index + 1;
      end
    end
  endfunction

  // Steps the model to the end label. Returns 0, with an error counted, on a
  // trap or when the step limit is reached first.
  function automatic bit run_to_end(string name, cas_isa_model model, cas_prog prog, int limit,
                                    output int bundles);
    cas_commit        rec;
    logic      [31:0] stop_pc = prog.addr_of("end");
    bundles = 0;
    while (model.pc != stop_pc && !model.stopped && bundles < limit) begin
      rec = model.step();
      bundles++;
      if (rec != null && rec.trap) begin
        errors++;
        $display("[ERROR] %s: trap of cause %0d at %08h", name, rec.cause, rec.pc);
        return 0;
      end
    end
    if (model.pc != stop_pc) begin
      errors++;
      $display("[ERROR] %s: the model did not reach the end bundle in %0d bundles", name, bundles);
      return 0;
    end
    return 1;
  endfunction

  // --------------------------------------------------------------------------
  // Kernels
  // --------------------------------------------------------------------------
  if (1) begin : viterbi
`include "cas_viterbi_model.svh"
  end

  if (1) begin : fft
`include "cas_fft_model.svh"
  end

  if (1) begin : decode
`include "cas_turbo_decode_model.svh"
  end

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    string kernel;
    string build;
    string title;
    if (!$value$plusargs("kernel=%s", kernel)) kernel = "";
    if (!$value$plusargs("build=%s", build)) build = "m";
    build_m = build != "n";
    case (kernel)
      "viterbi": viterbi.run(title);
      "fft":     fft.run(title);
      "turbo_decode": decode.run(title);
      default: begin
        title = $sformatf("kernel '%s'", kernel);
        fail($sformatf("no %s on the ISA model", title));
      end
    endcase
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %s, %0d checks", title, checks);
    end else begin
      $display("TEST FAILED: %s, %0d errors in %0d checks", title, errors, checks);
    end
    $finish;
  end
endmodule

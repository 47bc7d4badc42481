// ============================================================================
// cas_kernel_pkg.sv : case-file reading and program end of the kernels
// ============================================================================
`timescale 1ns / 1ps

package cas_kernel_pkg;
  import cas_isa_pkg::*;

  // Next line of a case file that is neither empty nor a comment. Returns 0
  // at the end of the file.
  function automatic bit next_line(int handle, output string line);
    while (!$feof(
        handle
    )) begin
      line = "";
      void'($fgets(line, handle));
      if (line.len() != 0 && line.substr(0, 1) != "//") return 1;
    end
    line = "";
    return 0;
  endfunction

  // End bundle, a jump to itself, where the bench halts the core
  function automatic void end_program(cas_prog prog);
    prog.label("end");
    prog.one(cas_enc::j("J", 0));
    prog.finish();
  endfunction
endpackage

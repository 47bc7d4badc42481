// ============================================================================
// cas_isa_pkg.sv : ISA reference model, encoder and bundle generator
// ============================================================================
`timescale 1ns / 1ps

package cas_isa_pkg;

  `include "cas_isa_enc.svh"
  `include "cas_isa_model.svh"
  `include "cas_isa_gen.svh"

endpackage

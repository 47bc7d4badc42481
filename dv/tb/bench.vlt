// ============================================================================
// bench.vlt : lint waivers for the top-level bench and the model
// ============================================================================
`verilator_config

// One class per include file, named after its role rather than the class
lint_off -rule DECLFILENAME -file "dv/*"

// Constructor arguments carry the names of the members they set
lint_off -rule VARHIDDEN -file "dv/*"

// Bench arithmetic mixes int with sized fields on purpose
lint_off -rule WIDTHEXPAND -file "dv/*"
lint_off -rule WIDTHTRUNC -file "dv/*"

// Class members written by other classes and interface signals the bench
// leaves unread look undriven or unused to the linter
lint_off -rule UNDRIVEN -file "dv/*"
lint_off -rule UNUSEDSIGNAL -file "dv/*"
lint_off -rule UNUSEDPARAM -file "dv/*"

// The trace monitor counts port errors from a clocked process
lint_off -rule BLKSEQ -file "dv/tb/tb_cas_top.sv"

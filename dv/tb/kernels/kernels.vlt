// ============================================================================
// kernels.vlt : lint waiver of the kernel benches
// ============================================================================
`verilator_config

// The trace monitor counts port errors from a clocked process
lint_off -rule BLKSEQ -file "dv/tb/kernels/cas_kernel_harness.svh"

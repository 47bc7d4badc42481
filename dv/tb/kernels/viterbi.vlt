// ============================================================================
// viterbi.vlt : lint waiver of the Viterbi kernel bench
// ============================================================================
`verilator_config

// The trace monitor counts port errors from a clocked process
lint_off -rule BLKSEQ -file "dv/tb/kernels/tb_viterbi_kernel.sv"

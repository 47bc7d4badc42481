// ============================================================================
// lint_waivers.vlt : Verilator lint waivers of the RTL
// ============================================================================
`verilator_config

// The package holds the constants of every unit and both builds, so a
// build that leaves some of them unread is normal.
lint_off -rule UNUSEDPARAM -file "*rtl/common/cas_pkg.sv"

// The commit trace, the arbiter's urgency and wait counts and the host domain
// are read by the testbench and the bound checkers only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cas_dsp.sv" -match "*'trace'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cas_dsp.sv" -match "*'arb_urgent'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cas_dsp.sv" -match "*'arb_wait'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cas_dsp.sv" -match "*'host_domain'*"

// The bound checkers wait for the first reset, so the flags that record it
// start from their initial values.
lint_off -rule PROCASSINIT -file "*rtl/chk/*" -match "*reset_seen_q*"

// Most checkers leave the reset gate's flag open and read only its reset.
lint_off -rule PINCONNECTEMPTY -file "*rtl/chk/*" -match "*'seen'*"

// The look-ahead takes only the line and syllable span of a picked entry.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fetch/cas_fetch_queue.sv" -match "*'entry'*"

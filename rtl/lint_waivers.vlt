`verilator_config

// The package holds the constants of every unit and both builds, so a
// build that leaves some of them unread is normal.
lint_off -rule UNUSEDPARAM -file "*rtl/common/cas_pkg.sv"

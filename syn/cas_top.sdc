# ============================================================================
# cas_top.sdc : timing constraints of cas_top_m and cas_top_n
# ============================================================================
# Times are in picoseconds, the unit of the ASAP7 standard cells.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period   3255
set clock_port     clk
set clock_uncert   50

create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty $clock_uncert [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
set input_max      [expr {0.40 * $clock_period}]
set input_min      [expr {0.05 * $clock_period}]
set output_max     [expr {0.40 * $clock_period}]
set output_min     [expr {0.05 * $clock_period}]

set excluded_ports [list $clock_port rst_n rst]
set data_inputs    {}
foreach port [all_inputs] {
  set port_name [get_full_name $port]
  if {[lsearch -exact $excluded_ports [regsub {\[.*\]$} $port_name {}]] < 0} {
    lappend data_inputs $port
  }
}

set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -min $output_min -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Maximum port budgets
# ----------------------------------------------------------------------------
# A top (cas_top_m, cas_top_n) faces the outside of the design, so its ports
# keep the uniform budgets above. A unit laid out alone takes the maximum delay
# of each port from syn/budgets.tcl, which syn/derive_budgets.py writes from
# the whole-build timing (make budgets-timing for each build, then make
# budgets); the minimum (hold) budgets above are not changed. Each budget
# follows one of the rules below, named in budgets.tcl beside its figure.
#
# split: a port wired to a port of another unit. The net has a window in the
#   whole build, from its latest arrival A to the earliest required time R of
#   its loads on the receiving side, both counted from the launching edge, and
#   the path through it must fit the period less the uncertainty, P - unc.
#   The net is split at one point s: the receiver's input delay is s and the
#   sender's output delay P - unc - s, so that the two budgets together
#   (X + Y = P - unc) leave the whole path inside the period. The slack of
#   the window, R - A, is shared in proportion to the delay on each side,
#   s = A + (R - A) * A / (A + P - unc - R), because a side that spends more
#   of the path gains more from layout and loses more to it; but each side
#   keeps at least budget_margin, s in [A + budget_margin, R - budget_margin],
#   for what layout adds to the whole-build estimate (wires to the die edge,
#   port buffers, clock skew). Each bit of a bus has its own budget, and a
#   bus whose bits all have the same is budgeted whole; the largest budget of
#   a bus on every bit would take time from the paths inside the unit between
#   a late input bit and an early output bit. A net that a unit laid out once
#   for both builds sends or receives is split once, at the window that both
#   builds leave it.
# top: a port wired straight to a port of the top, which faces the outside
#   of the design: it takes the top's own uniform budget (input_max,
#   output_max), as that port does.
# untimed: no timed path of the whole build crosses the net: a constant, an
#   output that nothing timed reads (the trace port, the low bits of an
#   address that the reader drops), or a bit that a build does not use. The
#   other side takes no time from such a port, so its maximum delay is 0: an
#   input arrives at the edge, an output need only settle within the cycle.
#   A bus that also carries timed bits takes the budget of those bits.
#   A bit that the whole build lacks, of a bus that it has (an interface port
#   of a unit laid out alone takes the interface's default width, wider than
#   build N's DTCM rows), is untimed too (port_budgets.tcl).
#   make budgets-check counts such connections apart, as they have no path
#   to fit. An input that a timed source drives but that nothing timed reads
#   keeps input_max, and an output read only by untimed logic output_max.
# reset: the block reset rst, from the top's rst_n through the top's one glue
#   inverter. It is not timed before the clock tree (see below), so the
#   whole build has no window for it; time_ports.tcl gives it the top's
#   uniform budget, as the top's rst_n would take.
#
# syn/check_budgets.py (make budgets-check) checks every connection between
# units against the period and every split point against its window with
# budget_margin.
set budget_margin  150

set design_name [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
if {[string match "cas_top_*" $design_name]} {
  set_input_delay  -max $input_max  -clock clk $data_inputs
  set_output_delay -max $output_max -clock clk [all_outputs]
} else {
  if {![info exists ::env(CAS_BUDGETS)] || ![info exists ::env(CAS_BUILD)]} {
    error "cas_top.sdc: unit $design_name without CAS_BUDGETS and CAS_BUILD"
  }
  source [file join [file dirname $::env(CAS_BUDGETS)] port_budgets.tcl]
  cas_budgets_load
  if {![cas_budgets_unit $::env(CAS_BUILD) $design_name]} {
    error "cas_top.sdc: $design_name has no budgets for build $::env(CAS_BUILD) in $::env(CAS_BUDGETS)"
  }
  dict for {delay ports} [cas_budgets_group $::env(CAS_BUILD) $design_name input $data_inputs] {
    set_input_delay -max $delay -clock clk $ports
  }
  dict for {delay ports} [cas_budgets_group $::env(CAS_BUILD) $design_name output [all_outputs]] {
    set_output_delay -max $delay -clock clk $ports
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 10 [all_outputs]

# ----------------------------------------------------------------------------
# Reset and asynchronous inputs
# ----------------------------------------------------------------------------
# The reset (rst_n at the tops, rst in a unit laid out alone) gets its input
# delays from time_ports.tcl once the clock tree is built. Its net is
# unbuffered until then, so timing it here reports a fan-out that never exists.

# The interrupt lines of a top come from other clock domains and enter
# through cas_sync, so their first flop is not timed. Only a top has rst_n.
# The irq inputs of cas_mpu laid out alone come from the synchronizer's flops
# and stay timed.
set irq_ports [get_ports -quiet {irq[*]}]
if {[llength $irq_ports] > 0 && [llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from $irq_ports
}

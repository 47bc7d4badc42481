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

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 10 [all_outputs]

# ----------------------------------------------------------------------------
# Reset and asynchronous inputs
# ----------------------------------------------------------------------------
# The reset gets its input delays from time_ports.tcl once the clock tree is
# built. Its net is unbuffered until then, so timing it here reports a fan-out
# that never exists.

# The interrupt lines of a top come from other clock domains and enter
# through cas_sync, so their first flop is not timed. Only a top has rst_n,
# and the irq inputs of a unit synthesized alone stay timed.
set irq_ports [get_ports -quiet {irq[*]}]
if {[llength $irq_ports] > 0 && [llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from $irq_ports
}

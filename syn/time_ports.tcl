# ============================================================================
# time_ports.tcl : port delays on the built clock tree, then repair
# ============================================================================
# Runs after clock tree synthesis, in place of the flow's own repair at that
# stage (SKIP_CTS_REPAIR_TIMING), so that hold is repaired against these
# delays and not against the ideal ones of the SDC.

# ----------------------------------------------------------------------------
# Budgets, as in cas_top.sdc
# ----------------------------------------------------------------------------
set port_period  [get_property [get_clocks clk] period]
set input_max    [expr {0.40 * $port_period}]
set input_min    [expr {0.05 * $port_period}]
set output_max   [expr {0.40 * $port_period}]
set output_min   [expr {0.05 * $port_period}]

# ----------------------------------------------------------------------------
# Reference register
# ----------------------------------------------------------------------------
# The registers on the far side of every port hang on the same clock tree, so
# the port delays count from the clock at a register of median latency rather
# than at the clock port. Counted from the port, an input reached the
# registers 400 to 600 ps before their own clock edge, and hold could not be
# repaired without taking that time from setup. Macro clock pins are left out
# because the tree serves them early to cover their internal latency.
set block      [ord::get_db_block]
set reg_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set inst_name [get_full_name [get_property $pin instance]]
  set inst [$block findInst $inst_name]
  if {$inst ne "NULL" && [[$inst getMaster] isBlock]} {
    continue
  }
  lappend reg_clocks [list [get_property $pin arrival_max_rise] $pin]
}
# A block without registers has only paths from port to port, so its delays
# count from the clock port as in the SDC.
set reference {}
if {[llength $reg_clocks] == 0} {
  puts "time_ports.tcl: no register, so port delays count from the clock port"
} else {
  set reg_clocks [lsort -real -index 0 $reg_clocks]
  lassign [lindex $reg_clocks [expr {[llength $reg_clocks] / 2}]] ref_latency ref_pin
  set reference [list -reference_pin $ref_pin]
  puts [format "time_ports.tcl: port delays count from %s (%.1f ps, registers %.1f to %.1f ps)" \
    [get_full_name $ref_pin] $ref_latency [lindex $reg_clocks 0 0] [lindex $reg_clocks end 0]]
}

# ----------------------------------------------------------------------------
# Port delays, reset included
# ----------------------------------------------------------------------------
# The reset is timed from here on. Before the tree its net is unbuffered, and
# its fan-out made the placer chase paths that never exist.
set inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ne "clk"} {
    lappend inputs $port
  }
}
set_input_delay  -max $input_max  -clock clk {*}$reference $inputs
set_output_delay -max $output_max -clock clk {*}$reference [all_outputs]
set_input_delay  -min $input_min  -clock clk {*}$reference $inputs
set_output_delay -min $output_min -clock clk {*}$reference [all_outputs]

# ----------------------------------------------------------------------------
# Repair against the new delays
# ----------------------------------------------------------------------------
estimate_parasitics -placement
repair_timing -setup_margin $::env(SETUP_SLACK_MARGIN) -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -repair_tns $::env(TNS_END_PERCENT)
detailed_placement
check_placement -verbose

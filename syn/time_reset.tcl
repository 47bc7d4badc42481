# ============================================================================
# time_reset.tcl : reset input delays once the reset net is buffered
# ============================================================================
set reset_period [get_property [get_clocks clk] period]

foreach reset_name {rst_n rst} {
  set reset_port [get_ports -quiet $reset_name]
  if {[llength $reset_port] > 0} {
    set_input_delay -max [expr {0.40 * $reset_period}] -clock clk $reset_port
    set_input_delay -min [expr {0.05 * $reset_period}] -clock clk $reset_port
  }
}

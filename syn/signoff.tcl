# ============================================================================
# signoff.tcl : slack per corner and unrouted nets of a layout
# ============================================================================
# Runs at the end of the final report, once parasitics are estimated, and
# writes REPORTS_DIR/signoff.rpt with one "key value" line per figure.

set signoff_file [file join $::env(REPORTS_DIR) signoff.rpt]
set signoff      [open $signoff_file w]

# ----------------------------------------------------------------------------
# Worst slack per corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $signoff [format "setup_slack_%s %.2f" $corner [sta::worst_slack -max -corner $corner]]
  puts $signoff [format "hold_slack_%s %.2f" $corner [sta::worst_slack -min -corner $corner]]
}

# ----------------------------------------------------------------------------
# Signal nets with two or more pins and no wire
# ----------------------------------------------------------------------------
set signal_nets   0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    puts "signoff.tcl: net [$net getName] has no wire"
  }
}
puts $signoff "signal_nets $signal_nets"
puts $signoff "unrouted_nets $unrouted_nets"

# ----------------------------------------------------------------------------
# Ports without a separate minimum and maximum delay
# ----------------------------------------------------------------------------
# The constraints in force are written out and read back, because the port
# delays cannot be queried one port at a time.
set sdc_copy [file join $::env(RESULTS_DIR) signoff_ports.sdc]
write_sdc -no_timestamp $sdc_copy
set delays [dict create]
set sdc_file [open $sdc_copy r]
foreach line [split [read $sdc_file] "\n"] {
  if {![regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{(.*)\}\]$} $line \
      -> direction bound names]} {
    continue
  }
  foreach name $names {
    dict set delays "$direction $bound [string map {\\ {}} $name]" 1
  }
}
close $sdc_file

set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
set undelayed_ports 0
foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {$name in $clock_sources} {
      continue
    }
    foreach bound {min max} {
      if {![dict exists $delays "$direction $bound $name"]} {
        incr undelayed_ports
        puts "signoff.tcl: $direction $name has no $bound delay"
      }
    }
  }
}
puts $signoff "undelayed_ports $undelayed_ports"

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
set cells 0
set area  0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set microns [[ord::get_db_tech] getDbUnitsPerMicron]
puts $signoff "cells $cells"
puts $signoff [format "cell_area_um2 %.1f" [expr {$area / double($microns * $microns)}]]

close $signoff
puts "signoff.tcl: wrote $signoff_file"

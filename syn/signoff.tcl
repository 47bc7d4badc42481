# ============================================================================
# signoff.tcl : slack, limits and unrouted nets of a layout
# ============================================================================
# Runs at the end of the final report, once parasitics are extracted, and
# writes REPORTS_DIR/signoff.rpt with one "key value" line per figure, and
# REPORTS_DIR/signoff_limits.rpt with one line per pin past a limit.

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
# Slew, capacitance and fan-out limits per corner
# ----------------------------------------------------------------------------
# The violation counters of the timer add up all corners, so the violator
# table of each corner is read back instead. A line of it that does not
# parse goes to signoff.rpt as it stands, where the layout check refuses it.
set limit_kinds    {max_slew max_capacitance max_fanout}
set limit_sections {"max slew" max_slew "max capacitance" max_capacitance "max fanout" max_fanout}
set limit_row      {^(\S+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+) \(VIOLATED\)$}
set limits_file    [file join $::env(REPORTS_DIR) signoff_limits.rpt]
set limits         [open $limits_file w]
set limit_pins     [dict create]

foreach corner $::env(CORNERS) {
  set table_file [file join $::env(REPORTS_DIR) signoff_checks_$corner.rpt]
  report_check_types -max_slew -max_capacitance -max_fanout -violators -corner $corner > $table_file

  set counts [dict create]
  foreach kind $limit_kinds {
    dict set counts $kind 0
  }
  set kind ""
  set table [open $table_file r]
  foreach line [split [read $table] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [regexp {^-+$} $line] || [regexp {^Pin\s+Limit\s+\w+\s+Slack$} $line]} {
      continue
    }
    if {[dict exists $limit_sections $line]} {
      set kind [dict get $limit_sections $line]
      continue
    }
    if {$kind ne "" && [regexp $limit_row $line -> pin limit value slack]} {
      dict incr counts $kind
      dict set limit_pins $kind $pin 1
      puts $limits [format "%-3s %-15s %s %s %s %s" $corner $kind $pin $limit $value $slack]
      continue
    }
    puts $signoff "unread_limit_line $corner $line"
  }
  close $table

  foreach kind $limit_kinds {
    puts $signoff [format "%s_violations_%s %d" $kind $corner [dict get $counts $kind]]
  }
}
close $limits

# Pins past a limit at any corner, as the timer counts them, against the
# pins read from the tables
foreach {kind count} [list max_slew [sta::max_slew_violation_count] \
                          max_capacitance [sta::max_capacitance_violation_count] \
                          max_fanout [sta::max_fanout_violation_count]] {
  set listed [expr {[dict exists $limit_pins $kind] ? [dict size [dict get $limit_pins $kind]] : 0}]
  puts $signoff "${kind}_pins $count"
  if {$listed != $count} {
    puts $signoff "unread_limit_line $kind: the tables list $listed pins, the timer counts $count"
  }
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

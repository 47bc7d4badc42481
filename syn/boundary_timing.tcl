# ============================================================================
# boundary_timing.tcl : arrival and required times at every unit port bit
# ============================================================================
# OpenSTA (sta) script, run by tools/boundary_timing.sh on the netlist of a
# whole build that synthesis wrote with the units of pnr-units kept in place
# (make budgets-timing). It times that netlist at the slow corner under
# syn/cas_top.sdc (the tops' own ports keep their uniform budgets), with ideal
# clocks and without wires, and writes one line for every bit of every port of
# every unit instance:
#
#   port BUILD INSTANCE MODULE DIRECTION BIT ARRIVAL REQUIRED FAR_SIDE..
#
# ARRIVAL is the latest arrival at the net (at its driver), REQUIRED the
# earliest required time of its loads on the receiving side (inside the unit
# for an input, outside it for an output), both in ps from the launching edge,
# or "none" where no timed path reaches the net or leaves it. FAR_SIDE names
# what lies on the other side of the port: unit:MODULE:BIT for a port bit of
# another unit, top:PORT for a port of the top, glue:PIN for a cell outside
# every unit, const for a net without a driver. The report ends with a line
# "end PORT_BITS" so that a cut report is seen as such.
#
# Environment: CAS_LIBS (Liberty files, standard cells first), CAS_NETLIST,
# CAS_TOP, CAS_BUILD, CAS_UNITS (unit modules), CAS_SDC, CAS_REPORT.

foreach lib $::env(CAS_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CAS_NETLIST)
puts "boundary_timing.tcl: reading the netlist"
flush stdout
link_design $::env(CAS_TOP)
set ::env(DESIGN_NAME) $::env(CAS_TOP)
source $::env(CAS_SDC)

# Pin properties are read only once the timing is up to date.
puts "boundary_timing.tcl: timing"
flush stdout
report_worst_slack -max -digits 1

set build $::env(CAS_BUILD)
set units $::env(CAS_UNITS)
set untimed 1e20

# ----------------------------------------------------------------------------
# Unit instances
# ----------------------------------------------------------------------------
set instances [dict create]
foreach cell [get_cells *] {
  set module [get_property $cell ref_name]
  if {$module in $units} {
    dict set instances [get_full_name $cell] $module
  }
}
if {[dict size $instances] == 0} {
  puts stderr "boundary_timing.tcl: no unit instance in $::env(CAS_TOP)"
  exit 1
}

# The unit instance that holds a leaf pin, or "" outside every unit.
proc owner {name} {
  global instances
  foreach inst [dict keys $instances] {
    if {[string first "$inst/" $name] == 0} {
      return $inst
    }
  }
  return ""
}

# Latest arrival and earliest required time of a leaf pin or top port, over
# both edges, or {} where the pin is not timed.
proc pin_times {pin} {
  global untimed
  set arrival -1e30
  set required 1e30
  foreach edge {rise fall} {
    set a [get_property $pin arrival_max_$edge]
    set s [get_property $pin slack_max_$edge]
    if {$a eq "" || $s eq "" || abs($a) > $untimed || abs($s) > $untimed} {
      continue
    }
    set arrival  [expr {max($arrival, $a)}]
    set required [expr {min($required, $a + $s)}]
  }
  return [list $arrival $required]
}

proc fmt {value} {
  if {abs($value) > 1e20} {
    return none
  }
  return [format %.1f $value]
}

# ----------------------------------------------------------------------------
# Nets across the borders
# ----------------------------------------------------------------------------
# The nets that meet at a unit port are walked once, from the first unit port
# bit found on them, and the figures of every unit port bit on them are kept.
# Cells outside every unit (glue: the top's reset inverter, and the buffers
# and tie cells that synthesis puts between kept units) are walked through, so
# that the far side of a port is the unit or top port beyond them; the times
# of a port are those of its own net, so that an input's arrival counts the
# glue before it and an output's required time the glue after it. A tie cell
# is a constant. The clock is not a budgeted port, and the reset net, which
# reaches every register, is not timed before the clock tree (cas_top.sdc);
# both are written without times.
set lines [dict create]
proc walk_net {start} {
  global instances lines
  set queue [list $start]
  set seen_glue [dict create]
  set hpins {}
  set tops {}
  set constant 0
  set drivers [dict create]
  set loads [dict create]
  set index 0
  while {[llength $queue] > 0} {
    set net [lindex $queue 0]
    set queue [lrange $queue 1 end]
    dict set drivers $index {}
    dict set loads $index {}
    set iter [$net connected_pin_iterator]
    while {[$iter has_next]} {
      set pin [$iter next]
      set name [get_full_name $pin]
      if {[$pin is_top_level_port]} {
        lassign [pin_times $pin] pin_arrival pin_required
        lappend tops "top:$name"
        if {[get_property $pin direction] eq "input"} {
          dict lappend drivers $index [list "" $pin_arrival]
        } else {
          dict lappend loads $index [list "" $pin_required]
        }
      } elseif {[$pin is_hierarchical]} {
        set inst [get_full_name [$pin instance]]
        if {[dict exists $instances $inst]} {
          set bit [string range $name [expr {[string length $inst] + 1}] end]
          lappend hpins [list $inst $bit [get_property $pin direction] $index]
        }
      } else {
        set inst [owner $name]
        lassign [pin_times $pin] pin_arrival pin_required
        if {[$pin is_driver]} {
          dict lappend drivers $index [list $inst $pin_arrival]
        } else {
          dict lappend loads $index [list $inst $pin_required]
        }
        if {$inst eq ""} {
          # A glue cell: walk on through its other pins.
          set cell [$pin instance]
          set cell_name [get_full_name $cell]
          if {![dict exists $seen_glue $cell_name]} {
            dict set seen_glue $cell_name 1
            set inputs 0
            foreach other [get_pins -of_objects $cell] {
              if {[get_property $other direction] eq "input"} {
                incr inputs
              }
              if {[get_full_name $other] eq $name} {
                continue
              }
              set other_net [$other net]
              if {$other_net ne "NULL" && $other_net ne ""} {
                lappend queue $other_net
              }
            }
            if {$inputs == 0} {
              set constant 1
            }
          }
        }
      }
    }
    $iter finish
    incr index
  }
  set any_driver 0
  dict for {i list} $drivers {
    if {[llength $list] > 0} {
      set any_driver 1
    }
  }
  foreach hpin $hpins {
    lassign $hpin inst bit direction net_index
    set arrival -1e30
    foreach driver [dict get $drivers $net_index] {
      set arrival [expr {max($arrival, [lindex $driver 1])}]
    }
    set required 1e30
    foreach load [dict get $loads $net_index] {
      lassign $load load_inst load_required
      if {($load_inst eq $inst) == ($direction eq "input")} {
        set required [expr {min($required, $load_required)}]
      }
    }
    set far $tops
    if {$constant || !$any_driver} {
      lappend far const
    }
    foreach other $hpins {
      lassign $other other_inst other_bit
      if {$other_inst ne $inst} {
        lappend far "unit:[dict get $instances $other_inst]:$other_bit"
      }
    }
    dict set lines "$inst/$bit" [list $arrival $required $far]
  }
}

# ----------------------------------------------------------------------------
# Port bits
# ----------------------------------------------------------------------------
set report [open $::env(CAS_REPORT) w]
puts $report "# boundary_timing.tcl: build $build, top $::env(CAS_TOP), netlist $::env(CAS_NETLIST)"
puts $report "# slow corner, ideal clocks, no wires; times in ps; period [get_property [get_clocks clk] period]"
set bits 0
dict for {inst module} $instances {
  foreach hpin [get_pins -of_objects [get_cells $inst]] {
    set bit [string range [get_full_name $hpin] [expr {[string length $inst] + 1}] end]
    set direction [get_property $hpin direction]
    if {$direction ni {input output}} {
      puts stderr "boundary_timing.tcl: $inst/$bit is $direction"
      exit 1
    }
    if {$bit in {clk rst}} {
      puts $report [list port $build $inst $module $direction $bit none none [expr {$bit eq "clk" ? "clock" : "reset"}]]
      incr bits
      continue
    }
    if {![dict exists $lines "$inst/$bit"]} {
      set net [$hpin net]
      if {$net eq "NULL" || $net eq ""} {
        dict set lines "$inst/$bit" [list -1e30 1e30 const]
      } else {
        walk_net $net
      }
    }
    lassign [dict get $lines "$inst/$bit"] arrival required far
    if {[llength $far] == 0} {
      set far none
    }
    puts $report [concat [list port $build $inst $module $direction $bit] \
      [fmt $arrival] [fmt $required] [lsort -unique $far]]
    incr bits
  }
  puts "boundary_timing.tcl: $inst ($module) done, $bits port bits so far"
  flush stdout
}
puts $report "end $bits"
close $report
puts "boundary_timing.tcl: $bits port bits of [dict size $instances] unit instances in $::env(CAS_REPORT)"

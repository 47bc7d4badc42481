# ============================================================================
# port_budgets.tcl : maximum port delays of a unit laid out alone
# ============================================================================
# Sourced by cas_top.sdc and by time_ports.tcl, so that both set the same
# budgets. It reads syn/budgets.tcl (CAS_BUDGETS), which make budgets writes
# from the whole-build timing; the rules behind each figure are stated in
# cas_top.sdc. A unit's port without a budget is an error, not a default.

namespace eval cas_budgets {
  variable entries [dict create]
}

# One line of budgets.tcl: the maximum delay of a port (a whole bus, or one
# bit as NAME[i] where the bits differ) of a unit in a build, and its rule.
proc cas_budget {build unit direction port delay rule} {
  dict set cas_budgets::entries $build $unit $direction $port [list $delay $rule]
}

proc cas_budgets_load {} {
  if {![info exists ::env(CAS_BUDGETS)] || ![file readable $::env(CAS_BUDGETS)]} {
    error "port_budgets.tcl: no budget file (CAS_BUDGETS)"
  }
  set cas_budgets::entries [dict create]
  uplevel #0 [list source $::env(CAS_BUDGETS)]
}

# Whether the design is a unit with budgets in this build. A top is not: its
# own ports keep the uniform budgets of the SDC.
proc cas_budgets_unit {build unit} {
  return [dict exists $cas_budgets::entries $build $unit]
}

# The maximum delays of the given ports as a dict from delay to the ports that
# take it, so that each delay is set once.
proc cas_budgets_group {build unit direction ports} {
  set groups [dict create]
  if {![dict exists $cas_budgets::entries $build $unit $direction]} {
    dict set cas_budgets::entries $build $unit $direction [dict create]
  }
  set missing {}
  foreach port $ports {
    set name [get_full_name $port]
    set base [regsub {\[[0-9]+\]$} $name {}]
    set key ""
    foreach candidate [list $name $base] {
      if {[dict exists $cas_budgets::entries $build $unit $direction $candidate]} {
        set key $candidate
        break
      }
    }
    if {$key eq ""} {
      # A bit that the whole build does not have, of a bus that it has: an
      # interface port of a unit laid out alone takes the interface's default
      # width, which can be wider than the build's (the DTCM rows of build
      # N). No path of the whole build runs through it: rule untimed.
      set bus [dict filter [dict get $cas_budgets::entries $build $unit $direction] key "$base\\\[*"]
      if {$name ne $base && [dict size $bus] > 0} {
        dict lappend groups 0.0 $port
        continue
      }
      lappend missing $name
      continue
    }
    set delay [lindex [dict get $cas_budgets::entries $build $unit $direction $key] 0]
    dict lappend groups $delay $port
  }
  if {[llength $missing] > 0} {
    error "port_budgets.tcl: $unit (build $build): no budget for the $direction [join [lrange $missing 0 9] {, }]\
      ([llength $missing] in all)"
  }
  return $groups
}

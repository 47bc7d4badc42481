# ============================================================================
# route_repair.tcl : slew and load repair on the global routes
# ============================================================================
# Runs after the flow's own repair at global routing, whose setup and hold
# repair resizes cells and adds buffers with no slew repair behind it. A
# buffer that repair plans on the straight line can end on a detour of the
# global routes, so repair is repeated on those routes until no pin is past
# its limit, for at most ROUTE_REPAIR_PASSES passes.

proc limit_violations {} {
  return [expr {[sta::max_slew_violation_count] + [sta::max_capacitance_violation_count] \
    + [sta::max_fanout_violation_count]}]
}

estimate_parasitics -global_routing
for {set pass 1} {$pass <= $::env(ROUTE_REPAIR_PASSES)} {incr pass} {
  set violations [limit_violations]
  puts "route_repair.tcl: pass $pass, $violations pins past a limit"
  if {$violations == 0} {
    break
  }

  global_route -start_incremental
  repair_design -slew_margin $::env(SLEW_MARGIN) -cap_margin $::env(CAP_MARGIN)
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
}
puts "route_repair.tcl: [limit_violations] pins past a limit after repair"
check_placement -verbose

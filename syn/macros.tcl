# ============================================================================
# macros.tcl : SRAM macro placement of a whole build
# ============================================================================
# Every macro is placed here, relative to the core, so the automatic macro
# placer that runs next finds none left. Its placement on a flat netlist
# does not know which unit reads a macro. The instruction side sits on the
# west edge and the data side on the east edge, at the two ends of the
# pipeline. A macro has its pins on one long side, turned toward its logic.

set block  [ord::get_db_block]
set core   [$block getCoreArea]
set dbu    [$block getDbUnitsPerMicron]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_w [expr {double([$core dx]) / $dbu}]
set core_h [expr {double([$core dy]) / $dbu}]

set edge     6.0
set channel  24.0
set gap      4.0
set itcm_gap 12.0

# ----------------------------------------------------------------------------
# Macros by role
# ----------------------------------------------------------------------------
set dtcm {}
set itcm {}
set lbuf {}
set icache {}
set pool {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  set plain [string map {\\ {}} $name]
  if {[regexp {u_dtcm\.g_bank\[(\d+)\]\.u_bank\.g_half\[(\d+)\]} $plain -> bank half]} {
    lappend dtcm [list $bank $half $name]
  } elseif {[regexp {u_itcm\.g_macro\[(\d+)\]} $plain -> index]} {
    lappend itcm [list $index $name]
  } elseif {[regexp {u_icache\.g_half\[(\d+)\]\.g_way\[(\d+)\]} $plain -> half way]} {
    lappend icache [list [expr {2 * $half + $way}] $name]
  } elseif {[string match "*u_lbuf.*" $plain]} {
    lappend lbuf $name
  } elseif {[string match "*u_dma.*" $plain]} {
    lappend pool $name
  } else {
    error "macros.tcl: no place for macro $plain"
  }
}

proc macro_size {name} {
  set inst   [[ord::get_db_block] findInst $name]
  set dbu    [[ord::get_db_block] getDbUnitsPerMicron]
  set master [$inst getMaster]
  return [list [expr {double([$master getWidth]) / $dbu}] [expr {double([$master getHeight]) / $dbu}]]
}

proc put {name x y orient} {
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
  puts [format "macros.tcl: %-70s %9.3f %9.3f %s" $name $x $y $orient]
}

# ----------------------------------------------------------------------------
# ITCM and loop buffer beside fetch
# ----------------------------------------------------------------------------
# Two columns on the west edge, both mirrored so that the pins face east. The
# channel between the columns takes the pins of the outer one, whose wires
# cross the inner column above the macros' own layers. The macros of a column
# stand 12 um apart so that wires also pass between them on the lower layers.
# With 4 um, the crossing was full beside the middle of the inner column, and
# global routing took nets there round detours of up to 250 um, which left
# their loads past the slew limit.
set itcm [lsort -integer -index 0 $itcm]
lassign [macro_size [lindex $itcm 0 1]] itcm_w itcm_h
set column_h [expr {4 * $itcm_h + 3 * $itcm_gap}]
if {[llength $lbuf] > 0} {
  lassign [macro_size [lindex $lbuf 0]] lbuf_w lbuf_h
  set inner_h [expr {$column_h + $itcm_gap + $lbuf_h}]
} else {
  set inner_h $column_h
}
set outer_x [expr {$core_x + $edge}]
set inner_x [expr {$outer_x + $itcm_w + $channel}]
set outer_y [expr {$core_y + ($core_h - $column_h) / 2}]
set inner_y [expr {$core_y + ($core_h - $inner_h) / 2}]
foreach entry $itcm {
  lassign $entry index name
  set row [expr {$index % 4}]
  if {$index < 4} {
    put $name $outer_x [expr {$outer_y + $row * ($itcm_h + $itcm_gap)}] MY
  } else {
    put $name $inner_x [expr {$inner_y + $row * ($itcm_h + $itcm_gap)}] MY
  }
}
foreach name $lbuf {
  put $name $inner_x [expr {$inner_y + $column_h + $itcm_gap}] MY
}

# ----------------------------------------------------------------------------
# Instruction cache beside the ITCM
# ----------------------------------------------------------------------------
# A third column east of the inner ITCM column, with its pins facing east
# toward the fetch logic like the ITCM's, even half below the odd half.
set west_end [expr {$inner_x + $itcm_w}]
if {[llength $icache] > 0} {
  set icache [lsort -integer -index 0 $icache]
  lassign [macro_size [lindex $icache 0 1]] cache_w cache_h
  set cache_x [expr {$inner_x + $itcm_w + $channel}]
  set cache_column_h [expr {[llength $icache] * $cache_h + ([llength $icache] - 1) * $itcm_gap}]
  set cache_y [expr {$core_y + ($core_h - $cache_column_h) / 2}]
  foreach entry $icache {
    lassign $entry index name
    put $name $cache_x [expr {$cache_y + $index * ($cache_h + $itcm_gap)}] MY
  }
  set west_end [expr {$cache_x + $cache_w}]
}

# ----------------------------------------------------------------------------
# DTCM banks around the arbiter and the load-store path
# ----------------------------------------------------------------------------
# Banks 0 to 3 in a row on the south edge and banks 4 to 7 on the north edge,
# both at the east end, with the arbiter and the load-store datapath between
# them. The two halves of a bank stand back to back with their pins facing
# out, so each channel between two banks holds the pins of both, and the
# last bank keeps a channel's width from the east edge for its pins.
set dtcm [lsort -integer -index 1 [lsort -integer -index 0 $dtcm]]
lassign [macro_size [lindex $dtcm 0 2]] bank_w bank_h
set pair_w  [expr {2 * $bank_w + $gap}]
set pitch   [expr {$pair_w + $channel}]
set banks_w [expr {4 * $pair_w + 3 * $channel}]
set first_x [expr {$core_x + $core_w - $channel - $banks_w}]
foreach entry $dtcm {
  lassign $entry bank half name
  set x [expr {$first_x + ($bank % 4) * $pitch + $half * ($bank_w + $gap)}]
  if {$bank < 4} {
    set y [expr {$core_y + $edge}]
  } else {
    set y [expr {$core_y + $core_h - $edge - $bank_h}]
  }
  put $name $x $y [expr {$half == 0 ? "R0" : "MY"}]
}

# ----------------------------------------------------------------------------
# DMA pools
# ----------------------------------------------------------------------------
# On the south edge between the instruction and data macros, where the DMA
# meets the DTCM arbiter and the system ports.
set pool_x [expr {$west_end + ($first_x - $west_end) / 2}]
foreach name [lsort $pool] {
  lassign [macro_size $name] pool_w pool_h
  put $name $pool_x [expr {$core_y + $edge}] MY
  set pool_x [expr {$pool_x + $pool_w + $channel}]
}

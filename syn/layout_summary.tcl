# Figures of the finished layout for layout_report.sh, one per line.
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set summary [open $::env(REPORTS_DIR)/6_summary.rpt w]

# TIMING PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $summary [format "%s %s wns %.1f tns %.1f" $check $corner \
      [worst_slack $side -corner $corner] [total_negative_slack $side -corner $corner]]
  }
}

# CELLS, MACROS AND AREA
# Fill and tap cells carry no logic and are left out.
set physical [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} { continue }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $units / $units}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "cell_area %.1f" $cell_area]
puts $summary [format "macro_area %.1f" $macro_area]
puts $summary [format "die_area %.1f" [expr {double([$die dx]) * [$die dy] / $units / $units}]]

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted } else { incr routed }
}
puts $summary "routed_nets $routed"
puts $summary "unrouted_nets $unrouted"
close $summary

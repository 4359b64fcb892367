# =============================================================================
# corners.tcl : slack per corner, cells, area and routing after the flow
# =============================================================================

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Setup and hold per corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack -scene $corner $min_max]
    set total [sta::total_negative_slack -scene $corner $min_max]
    puts $report [format "slack %s %s worst %.1f total %.1f" $corner $check $worst $total]
  }
}

# Standard cells without taps and fillers, then macros
set block [ord::get_db_block]
set cells 0
set cell_area 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type == "BLOCK"} {
    incr macros
  } elseif {$type == "CORE"} {
    incr cells
    set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
  }
}
set dbu [$block getDbUnitsPerMicron]
puts $report [format "cells %d area %.1f macros %d" $cells [expr {$cell_area / double($dbu * $dbu)}] $macros]

# Signal nets with more than one pin and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} { continue }
  if {[$net getITermCount] + [$net getBTermCount] < 2} { continue }
  if {[$net getWire] == "NULL"} { incr unrouted }
}
puts $report "unrouted $unrouted"
close $report

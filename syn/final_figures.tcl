# Figures of the finished layout for the report script, on the extracted parasitics

set figures [open $::env(REPORTS_DIR)/6_figures.rpt w]

# Worst slack per corner
foreach corner $::env(CORNERS) {
  puts $figures [format "slack %s setup %.2f" $corner [worst_slack -max -corner $corner]]
  puts $figures [format "slack %s hold %.2f" $corner [worst_slack -min -corner $corner]]
}

# Cells and area, without fill, tap and other physical-only cells
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]
puts $figures "cells $cells"
puts $figures "macros $macros"
puts $figures [format "cell area %.1f" $cell_area]
puts $figures [format "die area %.1f" $die_area]

# Nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "unrouted nets $unrouted"

# Violations that the router left, as markers in the database
set drc_category [$block findMarkerCategory DRC]
if {$drc_category eq "NULL"} {
  error "the layout has no DRC markers of the router"
}
puts $figures "router markers [$drc_category getMarkerCount]"
close $figures

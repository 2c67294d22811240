# ============================================================================
# signoff.tcl : slack per corner, wiring and area of the final layout
# ============================================================================

set signoff_file $::env(REPORTS_DIR)/signoff.rpt
set handle [open $signoff_file w]

# Slack per corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts $handle [format "slack %-5s setup %10.4f hold %10.4f" $corner $setup $hold]
}

# Signal nets with pins to join but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "unrouted nets $unrouted"

# Cells but fillers
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isFiller]} {
    incr cells
  }
}
puts $handle "cells $cells"

# Cell area and utilization
utl::redirectStringBegin
report_design_area
puts $handle [string trim [utl::redirectStringEnd]]
close $handle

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

# Setup slack of the paths that start at an input and of those that end at
# an output, per corner
proc port_slack {corner args} {
  set worst ""
  foreach path [find_timing_paths {*}$args -path_delay max -corner $corner -sort_by_slack] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return none
  }
  return [format %.4f $worst]
}

foreach corner $::env(CORNERS) {
  set input  [port_slack $corner -from [all_inputs -no_clocks]]
  set output [port_slack $corner -to [all_outputs]]
  puts $handle [format "ports %-5s input %10s output %10s" $corner $input $output]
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

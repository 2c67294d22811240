# ============================================================================
# synth.tcl : synthesis of one top on the SG13G2 slow corner
# ============================================================================
# Arguments: repository, top, file list, SDC, output folder and, optionally,
# the modules whose hierarchy is kept. The file list holds one source per
# line, relative to the repository.

lassign $argv repo top flist sdc out keep
set cells $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
set srams $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
file mkdir $out

if {[info exists ::env(SYN_THREADS)]} {
  set_thread_count $::env(SYN_THREADS)
}

# Libraries, macros last
read_liberty $cells/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob -nocomplain $srams/lib/*_slow_1p08V_125C.lib] {
  read_liberty $lib
}
read_lef -tech $cells/lef/sg13g2_tech.lef
read_lef -library $cells/lef/sg13g2_stdcell.lef
foreach lef [glob -nocomplain $srams/lef/*.lef] {
  read_lef -library $lef
}

set_design_rules -same_polarity

# Sources
set sources {}
set handle [open $flist]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $repo/$line
}
close $handle

read_rtl -top $top -define SYNTHESIS {*}$sources
if {$keep ne ""} {
  set_keep_hierarchy {*}$keep
}
link_design $top
read_sdc $sdc

# Synthesis spends the estimated slack on area, and its estimate runs ahead
# of the netlist timing, so a setup margin may be set for the build alone.
if {[info exists ::env(SYN_MARGIN)]} {
  set_clock_uncertainty -setup $::env(SYN_MARGIN) [all_clocks]
}

synthesize

write_netlist $out/$top.v

# Reports
set_clock_uncertainty -setup 0 [all_clocks]
report_worst_slack -max
report_tns
report_checks -path_count 3
report_design_area
report_cell_usage
report_checks -path_count 200 -format end
report_estimate -path_count 4

# Paths over the nets of the top level, that is between kept units. Reports
# estimate every wire from the area of the whole netlist, so the paths
# inside a unit are timed again by time_unit.tcl on that unit alone.
if {$keep ne ""} {
  puts "paths between units"
  report_checks -through [get_nets -regexp {[^/]+}] -path_count 200 -format end
}

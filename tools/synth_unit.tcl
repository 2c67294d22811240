# ============================================================================
# synth_unit.tcl : synthesis of one layout unit for the router
# ============================================================================
# Arguments: repository, top, file list, SDC, output folder, late derate of
# data paths, then parameters of the top as NAME=VALUE.

set params [lassign $argv repo top flist sdc out derate]
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
file mkdir $out

if {[info exists ::env(SYN_THREADS)]} {
  set_thread_count $::env(SYN_THREADS)
}

# Libraries of the layout platform, macros last
read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [lsort [glob $platform/lib/RM_IHPSG13_1P_*_slow_1p08V_125C.lib]] {
  read_liberty $lib
}
read_lef -tech $platform/lef/sg13g2_tech.lef
read_lef -library $platform/lef/sg13g2_stdcell.lef
foreach lef [lsort [glob $platform/lef/RM_IHPSG13_1P_*.lef]] {
  read_lef -library $lef
}

# Cells the platform keeps out of the layout
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO}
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

set param_args {}
foreach param $params {
  lappend param_args -parameter $param
}
read_rtl -top $top -define SYNTHESIS {*}$param_args {*}$sources
link_design $top
read_sdc $sdc

# The estimate runs ahead of the routed timing, so data paths are derated
# during synthesis and the derate is removed for the reports. A derate
# scales with the path, where a fixed margin would put the short port
# budgets out of reach and relax the whole clock (FLOW-042).
set_timing_derate -late -data -cell_delay $derate

synthesize -stages $out/stages

write_netlist $out/$top.v

# Reports
unset_timing_derate
report_worst_slack -max
report_tns
report_checks -path_count 3
report_design_area
report_cell_usage

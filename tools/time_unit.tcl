# ============================================================================
# time_unit.tcl : timing of one unit of a synthesized netlist
# ============================================================================
# Arguments: netlist, module and SDC. The module is timed alone as written,
# so the wires of its nets are estimated from its own area.

lassign $argv netlist top sdc
set cells $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
set srams $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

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

read_rtl -top $top $netlist
link_design -as_written $top
read_sdc $sdc

# Reports
report_worst_slack -max
report_checks -path_count 10 -format end
report_design_area

# ============================================================================
# port_paths.tcl : port-to-port and port-to-register paths of a unit netlist
# ============================================================================

set period   12.5
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2

read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [lsort [glob $platform/lib/RM_IHPSG13_1P_*_slow_1p08V_125C.lib]] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
# Inputs and outputs each get a virtual clock of their own, so that a path
# can be told apart by where it starts and ends.
set clock_ports [get_ports -quiet clk_i]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $period $clock_ports
  set data_inputs [all_inputs -no_clocks]
} else {
  create_clock -name clk -period $period
  set data_inputs [all_inputs]
}
create_clock -name port_in  -period $period
create_clock -name port_out -period $period

set data_inputs [lsearch -all -inline -not -exact \
  [lmap port $data_inputs {get_full_name $port}] rst_ni]
set_input_delay  0 -clock port_in  [get_ports $data_inputs]
set_output_delay 0 -clock port_out [all_outputs]
set_load 0.010 [all_outputs]

# ----------------------------------------------------------------------------
# Ports by bus
# ----------------------------------------------------------------------------
proc bus_name {name} {
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

proc group_ports {names} {
  set buses [dict create]
  foreach name $names {
    dict lappend buses [bus_name $name] $name
  }
  return $buses
}

# Endpoints and delays of a report in the short end format
proc end_delays {args} {
  sta::redirect_string_begin
  report_checks {*}$args -format end \
    -group_path_count 1000000 -endpoint_path_count 1
  set text [sta::redirect_string_end]
  set ends {}
  foreach line [split $text "\n"] {
    if {[regexp {^(\S+) \((output|[^)]+)\)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)} \
           $line -> pin kind required actual slack]} {
      lappend ends [list $pin $kind $actual $slack]
    }
  }
  return $ends
}

set inputs  [group_ports $data_inputs]
set outputs [group_ports [lmap port [all_outputs] {get_full_name $port}]]

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
# Per input bus the worst delay to a register, setup included, and every
# output bus that it reaches without a register, with the worst delay. Per
# output bus the worst delay from a register.
foreach bus [lsort [dict keys $inputs]] {
  set bits [get_ports [dict get $inputs $bus]]
  set worst ""
  foreach end [end_delays -from $bits -to [get_clocks clk]] {
    set need [expr {$period - [lindex $end 3]}]
    if {$worst eq "" || $need > $worst} {
      set worst $need
    }
  }
  puts [format "in_reg\t%s\t%d\t%s" $bus [llength $bits] \
    [expr {$worst eq "" ? "-" : [format %.3f $worst]}]]

  set through [dict create]
  foreach end [end_delays -from $bits -to [get_clocks port_out]] {
    set out [bus_name [lindex $end 0]]
    set delay [lindex $end 2]
    if {![dict exists $through $out] || $delay > [dict get $through $out]} {
      dict set through $out $delay
    }
  }
  dict for {out delay} $through {
    puts [format "through\t%s\t%s\t%.3f" $bus $out $delay]
  }
}

foreach bus [lsort [dict keys $outputs]] {
  set bits [get_ports [dict get $outputs $bus]]
  set worst ""
  foreach end [end_delays -from [get_clocks clk] -to $bits] {
    if {$worst eq "" || [lindex $end 2] > $worst} {
      set worst [lindex $end 2]
    }
  }
  puts [format "reg_out\t%s\t%d\t%s" $bus [llength $bits] \
    [expr {$worst eq "" ? "-" : [format %.3f $worst]}]]
}

puts "end of report"

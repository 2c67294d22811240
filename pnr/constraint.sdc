# ============================================================================
# constraint.sdc : 80 MHz constraints for one layout unit
# ============================================================================

set clk_period 12.5
set clk_port   clk_i

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# A unit without a clock port (the microcode ROM) is timed against a virtual
# clock of the same period.
if {[llength [get_ports -quiet $clk_port]] > 0} {
  create_clock -name clk -period $clk_period [get_ports $clk_port]
  set data_inputs [all_inputs -no_clocks]
} else {
  create_clock -name clk -period $clk_period
  set data_inputs [all_inputs]
}

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Inputs arrive from registers of the neighbouring unit after some logic,
# outputs feed a short path into the neighbour's registers.
set input_max   [expr {0.40 * $clk_period}]
set input_min   0.20
set output_max  [expr {0.20 * $clk_period}]
set output_min  -0.20

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_load 0.010 [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# The reset net has no buffers until placement repairs it, so it is left out
# of timing until then. A hook before clock tree synthesis restores it.
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

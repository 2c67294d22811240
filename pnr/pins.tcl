# ============================================================================
# pins.tcl : pin constraints of the context's layout
# ============================================================================
# The clock port sits at the middle of the top edge, so that the clock tree
# starts from the middle of a side of the die rather than from a corner.

set die_box [ord::get_die_area]
set die_mid [expr {([lindex $die_box 0] + [lindex $die_box 2]) / 2.0}]
set_io_pin_constraint -pin_names clk_i \
  -region top:[expr {$die_mid - 10}]-[expr {$die_mid + 10}]

# ============================================================================
# bdl_unit.sdc : 80 MHz clock for one unit timed alone
# ============================================================================

# Only the clock is set. The unit's ports stay untimed here, because the
# paths through them are timed in the whole top.
if {[llength [get_ports -quiet clk_i]] > 0} {
  create_clock -name clk -period 12.5 [get_ports clk_i]
}

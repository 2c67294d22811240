# ============================================================================
# reset_timing.tcl : time the reset once placement has buffered it
# ============================================================================

if {![info exists ::env(PNR_ASYNC_RESET)]} {
  set reset_ports [get_ports -quiet rst_ni]
  if {[llength $reset_ports] > 0} {
    unset_path_exceptions -from $reset_ports
  }
}

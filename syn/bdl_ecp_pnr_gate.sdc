# ============================================================================
# bdl_ecp_pnr_gate.sdc : clock of the two-slot netlist for gate-level tests
# ============================================================================

create_clock -name clk -period 12.5 [get_ports clk_i]

set_false_path -from [get_ports rst_ni]

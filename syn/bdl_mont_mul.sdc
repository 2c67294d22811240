# ============================================================================
# bdl_mont_mul.sdc : 80 MHz constraints for the multiplier alone
# ============================================================================

create_clock -name clk -period 12.5 [get_ports clk_i]

# Operands come from the register bank read in the issue cycle
set_input_delay  5.0 -clock clk [get_ports {req_i kill_i}]
set_output_delay 2.5 -clock clk [all_outputs]

set_false_path -from [get_ports rst_ni]

# ============================================================================
# bdl_ecp_top.sdc : 80 MHz constraints for the whole block
# ============================================================================

create_clock -name clk -period 12.5 [get_ports clk_i]

# ----------------------------------------------------------------------------
# Data ports
# ----------------------------------------------------------------------------
# The reset is left out, since it enters through the synchronizer.
set data_inputs  [get_ports {axil_req_i axi_rsp_i entropy_valid_i entropy_i}]
set data_outputs [get_ports {axil_rsp_o axi_req_o entropy_ready_o irq_done_o irq_error_o alarm_o}]

set_input_delay  -max 5.0 -clock clk $data_inputs
set_input_delay  -min 0.5 -clock clk $data_inputs
set_output_delay -max 5.0 -clock clk $data_outputs
set_output_delay -min 0.5 -clock clk $data_outputs

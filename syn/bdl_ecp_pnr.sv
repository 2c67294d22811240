// ============================================================================
// bdl_ecp_pnr.sv : two-slot build of the engine for layout
// ============================================================================

module bdl_ecp_pnr
  import bdl_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  bdl_axil_req_t axil_req_i,
  output bdl_axil_rsp_t axil_rsp_o,
  output bdl_axi_req_t  axi_req_o,
  input  bdl_axi_rsp_t  axi_rsp_i,
  input  logic          entropy_valid_i,
  input  logic [31:0]   entropy_i,
  output logic          entropy_ready_o,
  output logic          irq_done_o,
  output logic          irq_error_o,
  output logic          alarm_o
);

  bdl_ecp_top #(
    .Cfg       (BDL_CFG_PNR),
    .axil_req_t(bdl_axil_req_t),
    .axil_rsp_t(bdl_axil_rsp_t),
    .axi_req_t (bdl_axi_req_t),
    .axi_rsp_t (bdl_axi_rsp_t)
  ) u_top (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .axil_req_i     (axil_req_i),
    .axil_rsp_o     (axil_rsp_o),
    .axi_req_o      (axi_req_o),
    .axi_rsp_i      (axi_rsp_i),
    .entropy_valid_i(entropy_valid_i),
    .entropy_i      (entropy_i),
    .entropy_ready_o(entropy_ready_o),
    .irq_done_o     (irq_done_o),
    .irq_error_o    (irq_error_o),
    .alarm_o        (alarm_o)
  );

endmodule

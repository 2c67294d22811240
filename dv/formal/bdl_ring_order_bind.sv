// ============================================================================
// bdl_ring_order_bind.sv : ring order checker binding
// ============================================================================

bind bdl_bus bdl_ring_order_chk u_ring_order_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .axi_req_i     (axi_req_o),
    .axi_rsp_i     (axi_rsp_i),
    .ring_cfg_i    (ring_cfg_i),
    .ring_sts_i    (ring_sts_o),
    .desc_valid_i  (desc_valid_o),
    .desc_i        (desc_o),
    .desc_ready_i  (desc_ready_i),
    .done_valid_i  (done_valid_i),
    .done_i        (done_i),
    .done_ready_i  (done_ready_o),
    .rd_req_valid_i(rd_req_valid),
    .rd_req_addr_i (rd_req_addr),
    .rd_req_len_i  (rd_req_len),
    .rd_req_ready_i(rd_req_ready),
    .rd_valid_i    (rd_valid),
    .rd_data_i     (rd_data),
    .rd_last_i     (rd_last),
    .rd_drop_i     (rd_drop),
    .wr_req_valid_i(wr_req_valid),
    .wr_req_addr_i (wr_req_addr),
    .wr_req_len_i  (wr_req_len),
    .wr_req_ready_i(wr_req_ready)
);

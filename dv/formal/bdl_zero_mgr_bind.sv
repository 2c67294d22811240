// ============================================================================
// bdl_zero_mgr_bind.sv : manager data register checker binding
// ============================================================================

bind bdl_axi_mgr bdl_zero_mgr_chk u_zero_mgr_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd_valid_i(rd_valid_q),
    .rd_data_i (rd_data_q),
    .w_valid_i (w_valid_q),
    .w_data_i  (w_data_q),
    .w_strb_i  (w_strb_q)
);

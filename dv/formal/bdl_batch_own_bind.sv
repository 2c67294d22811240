// ============================================================================
// bdl_batch_own_bind.sv : batch-area ownership checker binding
// ============================================================================

bind bdl_comb bdl_batch_own_chk u_batch_own_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (batch_req_i),
    .grant_i(batch_grant_o),
    .owner_i(batch_owner_q),
    .prio_i (batch_prio_q)
);

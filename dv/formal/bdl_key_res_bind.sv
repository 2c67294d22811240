// ============================================================================
// bdl_key_res_bind.sv : key-slot reservation checker binding
// ============================================================================

bind bdl_keyslot bdl_key_res_chk u_key_res_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .host_valid_i(key_wr_i.valid),
    .host_slot_i (key_wr_i.slot),
    .clear_i     (clear_i),
    .alarm_i     (clear_all_i),
    .res_i       (res_i),
    .busy_i      (res_busy_o),
    .end_i       (res_end_i),
    .write_i     (res_write_i),
    .digest_i    (res_digest_i),
    .intact_i    (res_intact_o),
    .fault_i     (res_fault_o),
    .rec_i       (res_q),
    .put_ctx_i   (write_ok),
    .put_i       (put),
    .put_data_i  (put_data),
    .key_i       (key_q),
    .valid_i     (valid_q),
    .rd_slot_i   (rd_slot_i),
    .rd_data_i   (rd_data_o),
    .rd_valid_i  (rd_valid_o)
);

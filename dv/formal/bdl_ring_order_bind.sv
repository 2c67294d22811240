// ============================================================================
// bdl_ring_order_bind.sv : ring order checker binding
// ============================================================================

// The formatter drops the column alignment on the long hierarchical names,
// so it skips this bind.
// verilog_format: off
bind bdl_bus bdl_ring_order_chk u_ring_order_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .axi_req_i         (axi_req_o),
    .axi_rsp_i         (axi_rsp_i),
    .ring_cfg_i        (ring_cfg_i),
    .ring_sts_i        (ring_sts_o),
    .desc_valid_i      (desc_valid_o),
    .desc_i            (desc_o),
    .desc_ready_i      (desc_ready_i),
    .done_valid_i      (done_valid_i),
    .done_i            (done_i),
    .done_ready_i      (done_ready_o),
    .rd_req_valid_i    (rd_req_valid),
    .rd_req_addr_i     (rd_req_addr),
    .rd_req_len_i      (rd_req_len),
    .rd_req_ready_i    (rd_req_ready),
    .rd_valid_i        (rd_valid),
    .rd_data_i         (rd_data),
    .rd_last_i         (rd_last),
    .rd_drop_i         (rd_drop),
    .wr_req_valid_i    (wr_req_valid),
    .wr_req_addr_i     (wr_req_addr),
    .wr_req_len_i      (wr_req_len),
    .wr_req_ready_i    (wr_req_ready),
    .wr_rsp_valid_i    (wr_rsp_valid),
    .wr_rsp_resp_i     (wr_rsp_resp),
    .ring_state_i      ({g_ring[1].u_ring.state_q,
                         g_ring[0].u_ring.state_q}),
    .ring_job_i        ({g_ring[1].u_ring.job_q,
                         g_ring[0].u_ring.job_q}),
    .ring_status_i     ({g_ring[1].u_ring.status_q,
                         g_ring[0].u_ring.status_q}),
    .ring_status_addr_i({g_ring[1].u_ring.status_addr_q,
                         g_ring[0].u_ring.status_addr_q}),
    .fetch_beat_i      ({g_ring[1].u_ring.u_fetch.desc_beat_q,
                         g_ring[0].u_ring.u_fetch.desc_beat_q}),
    .fetch_raw_i       ({g_ring[1].u_ring.u_fetch.desc_raw_q,
                         g_ring[0].u_ring.u_fetch.desc_raw_q}),
    .rd_count_i        (rd_count),
    .wr_count_i        (wr_count),
    .burst_state_i     (u_axi_mgr.burst_state_q),
    .burst_ctx_i       (u_axi_mgr.burst_ctx_q),
    .burst_left_i      (u_axi_mgr.beats_left_q),
    .poison_i          (u_axi_mgr.poison_q)
);
// verilog_format: on

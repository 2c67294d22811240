// ============================================================================
// bdl_zero_hash_bind.sv : hash unit zeroization checker binding
// ============================================================================

bind bdl_hash bdl_zero_hash_chk u_zero_hash_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_i(clear_i),
    .start_i(start_i),
    .state_i(state_q),
    .work_i(work_o),
    .done_i(done_o),
    .buffer_zero_i(buffer_q == '0),
    .chain_zero_i(h_q == '0),
    .vector_zero_i((v_q == '0) && (msg_q == '0)),
    .count_zero_i ((t_q == '0) && (total_q == '0) && (tail_q == '0) && (final_beats_q == '0) &&
                   (blocks_left_q == '0) && (beats_left_q == '0)),
    .digest_zero_i(digest_o == '0)
);

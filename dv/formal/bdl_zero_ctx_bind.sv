// ============================================================================
// bdl_zero_ctx_bind.sv : context zeroization checker binding
// ============================================================================

// The proof chooses the watched trigger freely, and simulation checks them all
`ifdef FORMAL
`define BDL_ZERO_PICK bdl_zero_ctx_env.pick_i
`else
`define BDL_ZERO_PICK 1'b0
`endif

bind bdl_ctx bdl_zero_ctx_chk u_zero_ctx_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .completion_i(((state_q == CTX_RUN) && eng_done) || hash_complete),
    .abort_i     (abort_i),
    .job_active_i(job_active_q),
    .done_take_i (done_take),
    .eng_clear_i (eng_clear),
    .eng_start_i (eng_start),
    .eng_load_i  (mask_load),
    .hash_clear_i(hash_clear_o),
    .hash_start_i(hash_start_o),
    .idle_i      (done_valid_o || desc_ready_o),
    .beat_i      (u_intake.beat_data_q),
    .opl_i       (opl_q),
    .pt_i        (pt_q),
    .key_hi_i    (key_hi_q),
    .z_i         (z_q),
    .rho_i       (rho_q),
    .mask_word_i (mask_word_q),
    .chunks_i    (u_segdec.chunk_q),
    .tails_i     ({u_segdec.tail_three_q, u_segdec.tail_two_q}),
    .commit_i    (u_segdec.commit_q),
    .length_i    (u_segdec.length_q),
    .result_i    (result_q),
    .has_result_i(has_result_q),
    .pick_i      (`BDL_ZERO_PICK)
);

`undef BDL_ZERO_PICK

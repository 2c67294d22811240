// ============================================================================
// bdl_zero_ctx_env.sv : proof environment of the context zeroization bound
// ============================================================================

// Every input of the context is free, and so is every output of its engine,
// which bdl_engine_free.sv reads from the eng_ inputs below. The checker is
// bound in by bdl_zero_ctx_bind.sv, and takes its trigger choice from pick_i.
module bdl_zero_ctx_env
  import bdl_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           desc_valid_i,
    input bdl_desc_t                      desc_i,
    input bdl_opnd_beat_t                 opnd_i,
    input logic                           opnd_done_i,
    input logic                           opnd_err_i,
    input logic                           abort_i,
    input logic                           commit_i,
    input logic                           done_ready_i,
    input logic                           result_clear_i,
    input key_t           [          1:0] key_data_i,
    input logic           [          1:0] key_valid_i,
    input logic                           key_busy_i,
    input logic                           key_intact_i,
    input logic                           key_written_i,
    input logic                           key_fault_i,
    input logic                           hash_work_i,
    input logic                           hash_done_i,
    input key_t                           hash_digest_i,
    input logic                           hash_fault_i,
    input claim_e                         claim_i,
    input logic                           batch_grant_i,
    input table_mask_t    [MAX_SLOTS-1:0] slot_masks_i,
    input logic                           entropy_valid_i,
    input logic           [         31:0] entropy_i,
    input phase_t                         phase_i,
    input logic                           issue_i,
    input bdl_mul_rsp_t                   mul_rsp_i,
    input bdl_ram_rsp_t                   ram_rsp_i,
    input uop_t                           rom_word_i,
    input bdl_sb_req_t                    rom_sb_i,
    input logic                           rom_illegal_i,

    // Engine outputs
    input logic                         eng_busy_i,
    input logic                         eng_done_i,
    input logic                         eng_invalid_i,
    input logic                         eng_mismatch_i,
    input base_idx_t                    eng_first_index_i,
    input logic                         eng_fault_i,
    input fe_t                          eng_result_i,
    input logic                         eng_result_we_i,
    input logic                         eng_build_ok_i,
    input logic                         eng_mask_fault_i,
    input logic         [MAX_BASES-1:0] eng_mask_bad_i,
    input bdl_sb_req_t                  eng_sb_i,
    input logic                         eng_eb_busy_i,
    input logic                         eng_ram_busy_i,
    input bdl_mul_req_t                 eng_mul_i,
    input bdl_ram_req_t                 eng_ram_req_i,
    input logic         [         31:0] eng_cycles_i,
    input logic         [UCODE_AW-1:0] eng_rom_addr_i,

    // Trigger watched by the proof
    input logic pick_i
);

  bdl_ctx u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .desc_valid_i   (desc_valid_i),
      .desc_i         (desc_i),
      .desc_ready_o   (),
      .fetch_o        (),
      .opnd_i         (opnd_i),
      .opnd_done_i    (opnd_done_i),
      .opnd_err_i     (opnd_err_i),
      .abort_i        (abort_i),
      .commit_i       (commit_i),
      .done_valid_o   (),
      .done_o         (),
      .done_ready_i   (done_ready_i),
      .result_o       (),
      .result_clear_i (result_clear_i),
      .key_data_i     (key_data_i),
      .key_valid_i    (key_valid_i),
      .key_res_o      (),
      .key_busy_i     (key_busy_i),
      .key_end_o      (),
      .key_write_o    (),
      .key_intact_i   (key_intact_i),
      .key_written_i  (key_written_i),
      .key_fault_i    (key_fault_i),
      .hash_start_o   (),
      .hash_job_o     (),
      .hash_clear_o   (),
      .hash_work_i    (hash_work_i),
      .hash_done_i    (hash_done_i),
      .hash_digest_i  (hash_digest_i),
      .hash_fault_i   (hash_fault_i),
      .claim_o        (),
      .claim_i        (claim_i),
      .batch_req_o    (),
      .batch_grant_i  (batch_grant_i),
      .release_o      (),
      .slot_masks_i   (slot_masks_i),
      .drop_o         (),
      .entropy_valid_i(entropy_valid_i),
      .entropy_i      (entropy_i),
      .entropy_ready_o(),
      .phase_i        (phase_i),
      .flush_o        (),
      .kill_o         (),
      .sb_o           (),
      .eb_busy_o      (),
      .ram_busy_o     (),
      .issue_i        (issue_i),
      .mul_o          (),
      .mul_rsp_i      (mul_rsp_i),
      .ram_req_o      (),
      .ram_rsp_i      (ram_rsp_i),
      .rom_addr_o     (),
      .rom_word_i     (rom_word_i),
      .rom_sb_i       (rom_sb_i),
      .rom_illegal_i  (rom_illegal_i),
      .fault_o        (),
      .mask_fault_o   ()
  );

  // Reset once at the start
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started);
  end

endmodule

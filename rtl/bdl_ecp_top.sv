// ============================================================================
// bdl_ecp_top.sv : Badile-ECP top level
// ============================================================================

module bdl_ecp_top
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg        = bdl_pkg::BDL_CFG_DEFAULT,
    parameter type      axil_req_t = bdl_axil_req_t,
    parameter type      axil_rsp_t = bdl_axil_rsp_t,
    parameter type      axi_req_t  = bdl_axi_req_t,
    parameter type      axi_rsp_t  = bdl_axi_rsp_t
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  axil_req_t        axil_req_i,
    output axil_rsp_t        axil_rsp_o,
    output axi_req_t         axi_req_o,
    input  axi_rsp_t         axi_rsp_i,
    input  logic             entropy_valid_i,
    input  logic      [31:0] entropy_i,
    output logic             entropy_ready_o,
    output logic             irq_done_o,
    output logic             irq_error_o,
    output logic             alarm_o
);

  localparam int unsigned RomAddrW = bdl_ucode_pkg::UCODE_AW;
  localparam int unsigned KeyPorts = NUM_CTX * 2;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  bdl_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  phase_t phase;
  logic alarm;
  logic [FAULT_W-1:0] alarm_cause;
  logic alarm_clear;
  logic [FAULT_W-1:0] fault;

  // Registers and key slots
  bdl_ring_cfg_t [NUM_CTX-1:0] ring_cfg;
  bdl_ring_sts_t [NUM_CTX-1:0] ring_sts;
  bdl_key_wr_t key_wr;
  logic [NUM_KEYS-1:0] key_clear;
  logic [NUM_KEYS-1:0] key_valid;
  logic [KeyPorts-1:0][2:0] key_rd_slot;
  key_t [KeyPorts-1:0] key_rd_data;
  logic [KeyPorts-1:0] key_rd_valid;
  slot_info_t [MAX_SLOTS-1:0] slot_info;

  // Rings and contexts
  logic [NUM_CTX-1:0] desc_valid;
  bdl_desc_t [NUM_CTX-1:0] desc;
  logic [NUM_CTX-1:0] desc_ready;
  logic [NUM_CTX-1:0] fetch;
  bdl_opnd_beat_t [NUM_CTX-1:0] opnd;
  logic [NUM_CTX-1:0] opnd_done;
  logic [NUM_CTX-1:0] opnd_err;
  logic [NUM_CTX-1:0] abort;
  logic [NUM_CTX-1:0] done_valid;
  bdl_job_done_t [NUM_CTX-1:0] done;
  logic [NUM_CTX-1:0] done_ready;
  fe_t [NUM_CTX-1:0] result;
  logic [NUM_CTX-1:0] result_clear;
  logic [NUM_CTX-1:0] commit;
  logic [NUM_CTX-1:0] late_abort;

  // Hash units and key-slot reservations
  logic [NUM_CTX-1:0][HASH_SPACE_W-1:0] hash_space;
  logic [NUM_CTX-1:0] hash_claim;
  logic [NUM_CTX-1:0][3:0] hash_claim_len;
  logic [NUM_CTX-1:0] hash_beat_valid;
  word_t [NUM_CTX-1:0] hash_beat;
  logic [NUM_CTX-1:0] hash_start;
  bdl_hash_job_t [NUM_CTX-1:0] ctx_hash_job;
  bdl_hash_job_t [NUM_CTX-1:0] hash_job;
  logic [NUM_CTX-1:0] hash_clear;
  logic [NUM_CTX-1:0] hash_work;
  logic [NUM_CTX-1:0] hash_done;
  key_t [NUM_CTX-1:0] hash_digest;
  logic [NUM_CTX-1:0] hash_fault;
  bdl_key_res_t [NUM_CTX-1:0] key_res;
  logic [NUM_CTX-1:0] key_res_busy;
  logic [NUM_CTX-1:0] key_res_end;
  logic [NUM_CTX-1:0] key_res_write;
  logic [NUM_CTX-1:0] key_res_intact;
  logic [NUM_CTX-1:0] key_res_written;
  logic [NUM_CTX-1:0] key_res_fault;

  // Claims
  bdl_claim_req_t [NUM_CTX-1:0] claim_req;
  claim_e [NUM_CTX-1:0] claim_rsp;
  bdl_release_t [NUM_CTX-1:0] claim_release;
  table_mask_t [MAX_SLOTS-1:0] slot_masks;
  logic [NUM_CTX-1:0][MAX_SLOTS-1:0] slot_drop;
  logic [NUM_CTX-1:0] batch_req;
  logic [NUM_CTX-1:0] batch_grant;

  // Entropy
  logic [NUM_CTX-1:0] entropy_valid;
  logic [NUM_CTX-1:0] entropy_ready;

  // Scheduler and multipliers
  logic [NUM_CTX-1:0] flush;
  logic [NUM_CTX-1:0] kill;
  bdl_sb_req_t [NUM_CTX-1:0] sb;
  logic [NUM_CTX-1:0] eb_busy;
  logic [NUM_CTX-1:0] ram_busy;
  logic [NUM_CTX-1:0] issue;
  bdl_mul_req_t [NUM_CTX-1:0] ctx_mul;
  bdl_mul_rsp_t [NUM_CTX-1:0] ctx_rsp;
  bdl_mul_req_t [NUM_CTX-1:0] mul_req;
  bdl_mul_rsp_t [NUM_CTX-1:0] mul_rsp;

  // Table RAM and microcode
  bdl_ram_req_t [NUM_CTX-1:0] ram_req;
  bdl_ram_rsp_t [NUM_CTX-1:0] ram_rsp;
  logic [NUM_CTX-1:0][RomAddrW-1:0] rom_addr;
  uop_t [NUM_CTX-1:0] rom_word;
  bdl_sb_req_t [NUM_CTX-1:0] rom_sb;
  logic [NUM_CTX-1:0] rom_illegal;

  // Faults
  logic [NUM_CTX-1:0] ctx_fault;
  logic [NUM_CTX-1:0] mask_fault;
  logic comb_fault;
  logic [NUM_CTX-1:0] ring_fault;
  logic axi_fault;
  logic csr_fault;

  // --------------------------------------------------------------------------
  // Registers, key slots and alarm
  // --------------------------------------------------------------------------
  bdl_csr #(
      .Cfg       (Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .axil_req_i   (axil_req_i),
      .axil_rsp_o   (axil_rsp_o),
      .ring_cfg_o   (ring_cfg),
      .ring_sts_i   (ring_sts),
      .key_wr_o     (key_wr),
      .key_clear_o  (key_clear),
      .key_valid_i  (key_valid),
      .slot_info_i  (slot_info),
      .alarm_i      (alarm),
      .alarm_cause_i(alarm_cause),
      .alarm_clear_o(alarm_clear),
      .irq_done_o   (irq_done_o),
      .irq_error_o  (irq_error_o),
      .fault_o      (csr_fault)
  );

  bdl_keyslot u_keyslot (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .key_wr_i     (key_wr),
      .clear_i      (key_clear),
      .clear_all_i  (alarm),
      .valid_o      (key_valid),
      .rd_slot_i    (key_rd_slot),
      .rd_data_o    (key_rd_data),
      .rd_valid_o   (key_rd_valid),
      .res_i        (key_res),
      .res_busy_o   (key_res_busy),
      .res_end_i    (key_res_end),
      .res_write_i  (key_res_write),
      .res_digest_i (hash_digest),
      .res_commit_i (commit),
      .res_abort_i  (late_abort),
      .res_intact_o (key_res_intact),
      .res_written_o(key_res_written),
      .res_fault_o  (key_res_fault)
  );

  bdl_fault #(
      .Causes(FAULT_W)
  ) u_fault (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .fault_i(fault),
      .clear_i(alarm_clear),
      .alarm_o(alarm),
      .cause_o(alarm_cause)
  );

  assign alarm_o = alarm;

  // --------------------------------------------------------------------------
  // Rings and AXI manager
  // --------------------------------------------------------------------------
  bdl_bus #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_bus (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i),
      .phase_i          (phase),
      .ring_cfg_i       (ring_cfg),
      .ring_sts_o       (ring_sts),
      .halt_i           (alarm),
      .desc_valid_o     (desc_valid),
      .desc_o           (desc),
      .desc_ready_i     (desc_ready),
      .fetch_i          (fetch),
      .opnd_o           (opnd),
      .opnd_done_o      (opnd_done),
      .opnd_err_o       (opnd_err),
      .abort_o          (abort),
      .done_valid_i     (done_valid),
      .done_i           (done),
      .done_ready_o     (done_ready),
      .result_i         (result),
      .result_clear_o   (result_clear),
      .commit_o         (commit),
      .late_abort_o     (late_abort),
      .hash_space_i     (hash_space),
      .hash_claim_o     (hash_claim),
      .hash_claim_len_o (hash_claim_len),
      .hash_beat_valid_o(hash_beat_valid),
      .hash_beat_o      (hash_beat),
      .ring_fault_o     (ring_fault),
      .axi_fault_o      (axi_fault)
  );

  // --------------------------------------------------------------------------
  // Hand-off check, entropy arbiter and fault causes
  // --------------------------------------------------------------------------
  bdl_glue u_glue (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .desc_valid_i   (desc_valid),
      .desc_i         (desc),
      .desc_ready_i   (desc_ready),
      .entropy_valid_i(entropy_valid_i),
      .entropy_ready_i(entropy_ready),
      .entropy_valid_o(entropy_valid),
      .entropy_ready_o(entropy_ready_o),
      .ctx_fault_i    (ctx_fault),
      .mask_fault_i   (mask_fault),
      .comb_fault_i   (comb_fault),
      .ring_fault_i   (ring_fault),
      .axi_fault_i    (axi_fault),
      .csr_fault_i    (csr_fault),
      .fault_o        (fault)
  );

  // --------------------------------------------------------------------------
  // Contexts and microcode ROM
  // --------------------------------------------------------------------------
  // Key read selects, registered in the key slots
  assign key_rd_slot[0] = desc[0].key_sel[0].slot;
  assign key_rd_slot[1] = desc[0].key_sel[1].slot;
  assign key_rd_slot[2] = desc[1].key_sel[0].slot;
  assign key_rd_slot[3] = desc[1].key_sel[1].slot;

  bdl_ctx #(
      .Cfg  (Cfg),
      .CtxId(1'b0)
  ) u_ctx0 (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .desc_valid_i   (desc_valid[0]),
      .desc_i         (desc[0]),
      .desc_ready_o   (desc_ready[0]),
      .fetch_o        (fetch[0]),
      .opnd_i         (opnd[0]),
      .opnd_done_i    (opnd_done[0]),
      .opnd_err_i     (opnd_err[0]),
      .abort_i        (abort[0]),
      .commit_i       (commit[0]),
      .done_valid_o   (done_valid[0]),
      .done_o         (done[0]),
      .done_ready_i   (done_ready[0]),
      .result_o       (result[0]),
      .result_clear_i (result_clear[0]),
      .key_data_i     (key_rd_data[1:0]),
      .key_valid_i    (key_rd_valid[1:0]),
      .key_res_o      (key_res[0]),
      .key_busy_i     (key_res_busy[0]),
      .key_end_o      (key_res_end[0]),
      .key_write_o    (key_res_write[0]),
      .key_intact_i   (key_res_intact[0]),
      .key_written_i  (key_res_written[0]),
      .key_fault_i    (key_res_fault[0]),
      .hash_start_o   (hash_start[0]),
      .hash_job_o     (ctx_hash_job[0]),
      .hash_clear_o   (hash_clear[0]),
      .hash_work_i    (hash_work[0]),
      .hash_done_i    (hash_done[0]),
      .hash_digest_i  (hash_digest[0]),
      .hash_fault_i   (hash_fault[0]),
      .claim_o        (claim_req[0]),
      .claim_i        (claim_rsp[0]),
      .release_o      (claim_release[0]),
      .slot_masks_i   (slot_masks),
      .drop_o         (slot_drop[0]),
      .batch_req_o    (batch_req[0]),
      .batch_grant_i  (batch_grant[0]),
      .entropy_valid_i(entropy_valid[0]),
      .entropy_i      (entropy_i),
      .entropy_ready_o(entropy_ready[0]),
      .phase_i        (phase),
      .flush_o        (flush[0]),
      .kill_o         (kill[0]),
      .sb_o           (sb[0]),
      .eb_busy_o      (eb_busy[0]),
      .ram_busy_o     (ram_busy[0]),
      .issue_i        (issue[0]),
      .mul_o          (ctx_mul[0]),
      .mul_rsp_i      (ctx_rsp[0]),
      .ram_req_o      (ram_req[0]),
      .ram_rsp_i      (ram_rsp[0]),
      .rom_addr_o     (rom_addr[0]),
      .rom_word_i     (rom_word[0]),
      .rom_sb_i       (rom_sb[0]),
      .rom_illegal_i  (rom_illegal[0]),
      .fault_o        (ctx_fault[0]),
      .mask_fault_o   (mask_fault[0])
  );

  bdl_ctx #(
      .Cfg  (Cfg),
      .CtxId(1'b1)
  ) u_ctx1 (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .desc_valid_i   (desc_valid[1]),
      .desc_i         (desc[1]),
      .desc_ready_o   (desc_ready[1]),
      .fetch_o        (fetch[1]),
      .opnd_i         (opnd[1]),
      .opnd_done_i    (opnd_done[1]),
      .opnd_err_i     (opnd_err[1]),
      .abort_i        (abort[1]),
      .commit_i       (commit[1]),
      .done_valid_o   (done_valid[1]),
      .done_o         (done[1]),
      .done_ready_i   (done_ready[1]),
      .result_o       (result[1]),
      .result_clear_i (result_clear[1]),
      .key_data_i     (key_rd_data[3:2]),
      .key_valid_i    (key_rd_valid[3:2]),
      .key_res_o      (key_res[1]),
      .key_busy_i     (key_res_busy[1]),
      .key_end_o      (key_res_end[1]),
      .key_write_o    (key_res_write[1]),
      .key_intact_i   (key_res_intact[1]),
      .key_written_i  (key_res_written[1]),
      .key_fault_i    (key_res_fault[1]),
      .hash_start_o   (hash_start[1]),
      .hash_job_o     (ctx_hash_job[1]),
      .hash_clear_o   (hash_clear[1]),
      .hash_work_i    (hash_work[1]),
      .hash_done_i    (hash_done[1]),
      .hash_digest_i  (hash_digest[1]),
      .hash_fault_i   (hash_fault[1]),
      .claim_o        (claim_req[1]),
      .claim_i        (claim_rsp[1]),
      .release_o      (claim_release[1]),
      .slot_masks_i   (slot_masks),
      .drop_o         (slot_drop[1]),
      .batch_req_o    (batch_req[1]),
      .batch_grant_i  (batch_grant[1]),
      .entropy_valid_i(entropy_valid[1]),
      .entropy_i      (entropy_i),
      .entropy_ready_o(entropy_ready[1]),
      .phase_i        (phase),
      .flush_o        (flush[1]),
      .kill_o         (kill[1]),
      .sb_o           (sb[1]),
      .eb_busy_o      (eb_busy[1]),
      .ram_busy_o     (ram_busy[1]),
      .issue_i        (issue[1]),
      .mul_o          (ctx_mul[1]),
      .mul_rsp_i      (ctx_rsp[1]),
      .ram_req_o      (ram_req[1]),
      .ram_rsp_i      (ram_rsp[1]),
      .rom_addr_o     (rom_addr[1]),
      .rom_word_i     (rom_word[1]),
      .rom_sb_i       (rom_sb[1]),
      .rom_illegal_i  (rom_illegal[1]),
      .fault_o        (ctx_fault[1]),
      .mask_fault_o   (mask_fault[1])
  );

  // --------------------------------------------------------------------------
  // Hash units
  // --------------------------------------------------------------------------
  // The prefix is the key of select 0, read in the start cycle
  assign hash_job[0] = '{
          person: ctx_hash_job[0].person,
          msg_len: ctx_hash_job[0].msg_len,
          prefix: ctx_hash_job[0].prefix,
          prefix_key: key_rd_data[0]
      };
  assign hash_job[1] = '{
          person: ctx_hash_job[1].person,
          msg_len: ctx_hash_job[1].msg_len,
          prefix: ctx_hash_job[1].prefix,
          prefix_key: key_rd_data[2]
      };

  bdl_hash #(
      .Cfg(Cfg)
  ) u_hash0 (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .start_i     (hash_start[0]),
      .job_i       (hash_job[0]),
      .clear_i     (hash_clear[0]),
      .beat_valid_i(hash_beat_valid[0]),
      .beat_i      (hash_beat[0]),
      .space_o     (hash_space[0]),
      .claim_i     (hash_claim[0]),
      .claim_len_i (hash_claim_len[0]),
      .work_o      (hash_work[0]),
      .done_o      (hash_done[0]),
      .digest_o    (hash_digest[0]),
      .fault_o     (hash_fault[0])
  );

  bdl_hash #(
      .Cfg(Cfg)
  ) u_hash1 (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .start_i     (hash_start[1]),
      .job_i       (hash_job[1]),
      .clear_i     (hash_clear[1]),
      .beat_valid_i(hash_beat_valid[1]),
      .beat_i      (hash_beat[1]),
      .space_o     (hash_space[1]),
      .claim_i     (hash_claim[1]),
      .claim_len_i (hash_claim_len[1]),
      .work_o      (hash_work[1]),
      .done_o      (hash_done[1]),
      .digest_o    (hash_digest[1]),
      .fault_o     (hash_fault[1])
  );

  bdl_ucode_rom u_rom (
      .addr_i   (rom_addr),
      .word_o   (rom_word),
      .sb_o     (rom_sb),
      .illegal_o(rom_illegal)
  );

  // --------------------------------------------------------------------------
  // Slot scheduler and multipliers
  // --------------------------------------------------------------------------
  bdl_slot_sched #(
      .mul_req_t(bdl_mul_req_t),
      .mul_rsp_t(bdl_mul_rsp_t)
  ) u_sched (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .phase_o   (phase),
      .flush_i   (flush),
      .sb_i      (sb),
      .eb_busy_i (eb_busy),
      .ram_busy_i(ram_busy),
      .issue_o   (issue),
      .ctx_mul_i (ctx_mul),
      .mul_req_o (mul_req),
      .mul_rsp_i (mul_rsp),
      .ctx_rsp_o (ctx_rsp)
  );

  bdl_mont_mul #(
      .Cfg(Cfg)
  ) u_mul0 (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .req_i (mul_req[0]),
      .kill_i(kill),
      .rsp_o (mul_rsp[0])
  );

  bdl_mont_mul #(
      .Cfg(Cfg)
  ) u_mul1 (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .req_i (mul_req[1]),
      .kill_i(kill),
      .rsp_o (mul_rsp[1])
  );

  // --------------------------------------------------------------------------
  // Table RAM and slot states
  // --------------------------------------------------------------------------
  bdl_comb #(
      .Cfg(Cfg)
  ) u_comb (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .phase_i      (phase),
      .req_i        (ram_req),
      .rsp_o        (ram_rsp),
      .claim_i      (claim_req),
      .claim_o      (claim_rsp),
      .release_i    (claim_release),
      .drop_i       (slot_drop),
      .slot_info_o  (slot_info),
      .slot_masks_o (slot_masks),
      .batch_req_i  (batch_req),
      .batch_grant_o(batch_grant),
      .fault_o      (comb_fault)
  );

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_mask_fault_alarm :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    (mask_fault != '0) |=> alarm && alarm_cause[FAULT_MASK]);

  a_alarm_halts_keys :
  assert property (@(posedge clk_i) disable iff (!rst_n) $rose(alarm) |=> (key_valid == '0));
`endif

endmodule

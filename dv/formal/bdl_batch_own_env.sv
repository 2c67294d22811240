// ============================================================================
// bdl_batch_own_env.sv : proof environment of the batch-area ownership
// ============================================================================

// bdl_comb in its two-slot build, with every input free. The RAM is replaced
// by bdl_sram_free.sv, which reads ram_rdata_i. The checker is bound in by
// bdl_batch_own_bind.sv.
module bdl_batch_own_env
  import bdl_pkg::*;
(
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input phase_t                                                phase_i,
    input bdl_ram_req_t   [          NUM_CTX-1:0]                req_i,
    input bdl_claim_req_t [          NUM_CTX-1:0]                claim_i,
    input bdl_release_t   [          NUM_CTX-1:0]                release_i,
    input logic           [          NUM_CTX-1:0][MAX_SLOTS-1:0] drop_i,
    input logic           [          NUM_CTX-1:0]                batch_req_i,
    input logic           [FE_W+RAM_PARITY_W-1:0]                ram_rdata_i
);

  bdl_comb #(
      .Cfg(BDL_CFG_PNR)
  ) u_comb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .phase_i      (phase_i),
      .req_i        (req_i),
      .rsp_o        (),
      .claim_i      (claim_i),
      .claim_o      (),
      .release_i    (release_i),
      .drop_i       (drop_i),
      .slot_info_o  (),
      .slot_masks_o (),
      .batch_req_i  (batch_req_i),
      .batch_grant_o(),
      .fault_o      ()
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

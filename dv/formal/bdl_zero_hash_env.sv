// ============================================================================
// bdl_zero_hash_env.sv : proof environment of the hash unit zeroization
// ============================================================================

// Every input of the hash unit is free: start, clear, the job with its prefix
// key, the message beats and the claims. The checker is bound in by
// bdl_zero_hash_bind.sv.
module bdl_zero_hash_env
  import bdl_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                start_i,
    input bdl_hash_job_t       job_i,
    input logic                clear_i,
    input logic                beat_valid_i,
    input word_t               beat_i,
    input logic                claim_i,
    input logic          [3:0] claim_len_i
);

  bdl_hash u_hash (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .job_i       (job_i),
      .clear_i     (clear_i),
      .beat_valid_i(beat_valid_i),
      .beat_i      (beat_i),
      .space_o     (),
      .claim_i     (claim_i),
      .claim_len_i (claim_len_i),
      .work_o      (),
      .done_o      (),
      .digest_o    (),
      .fault_o     ()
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

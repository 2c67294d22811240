// ============================================================================
// bdl_key_res_env.sv : proof environment of the key-slot reservations
// ============================================================================

// Every input of the key slots is free: the host's key-window words, the
// KEY_CLEAR writes, the alarm, the read selects and, for both contexts, the
// reservation requests, ends, digest writes with their digests, commits and
// late aborts. The checker is bound in by bdl_key_res_bind.sv.
module bdl_key_res_env
  import bdl_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input bdl_key_wr_t                       key_wr_i,
    input logic         [ NUM_KEYS-1:0]      clear_i,
    input logic                              clear_all_i,
    input logic         [NUM_CTX*2-1:0][2:0] rd_slot_i,
    input bdl_key_res_t [  NUM_CTX-1:0]      res_i,
    input logic         [  NUM_CTX-1:0]      res_end_i,
    input logic         [  NUM_CTX-1:0]      res_write_i,
    input key_t         [  NUM_CTX-1:0]      res_digest_i,
    input logic         [  NUM_CTX-1:0]      res_commit_i,
    input logic         [  NUM_CTX-1:0]      res_abort_i
);

  bdl_keyslot u_keyslot (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .key_wr_i     (key_wr_i),
      .clear_i      (clear_i),
      .clear_all_i  (clear_all_i),
      .valid_o      (),
      .rd_slot_i    (rd_slot_i),
      .rd_data_o    (),
      .rd_valid_o   (),
      .res_i        (res_i),
      .res_busy_o   (),
      .res_end_i    (res_end_i),
      .res_write_i  (res_write_i),
      .res_digest_i (res_digest_i),
      .res_commit_i (res_commit_i),
      .res_abort_i  (res_abort_i),
      .res_intact_o (),
      .res_written_o(),
      .res_fault_o  ()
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

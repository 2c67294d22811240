// ============================================================================
// bdl_zero_ctx_chk.sv : zeroization bound of one context
// ============================================================================

// A job end or an abort must reach, within ZEROIZE_MAX cycles, a cycle in
// which the context is idle or offers its done, the operand beat register,
// the operand buffer, the key copies, the Z word, the rho words, the mask word
// and the segment decoder's registers are zero, the engine has been cleared
// since its last start or mask load and the hash unit since its last start.
// The result buffer must be zero too, except after a clean end with a result,
// which the buffer holds until the ring has written it. The engine and hash
// unit proofs show that a cleared unit holds only zeros.
module bdl_zero_ctx_chk
  import bdl_pkg::*;
#(
    localparam int unsigned ChunksW = PED_SEG_CHUNKS * PED_SEG_MAX
) (
    input logic clk_i,
    input logic rst_ni,

    // Events
    input logic completion_i,
    input logic abort_i,
    input logic job_active_i,
    input logic done_take_i,
    input logic eng_clear_i,
    input logic eng_start_i,
    input logic eng_load_i,
    input logic hash_clear_i,
    input logic hash_start_i,
    input logic idle_i,

    // Secret registers
    input word_t                beat_i,
    input fe_t  [MAX_BASES-1:0] opl_i,
    input fe_t                  pt_i,
    input fe_t  [          1:0] key_hi_i,
    input logic [         31:0] z_i,
    input rho_t [MAX_BASES-1:0] rho_i,
    input logic [         31:0] mask_word_i,
    input logic [  ChunksW-1:0] chunks_i,
    input logic [          1:0] tails_i,
    input logic                 commit_i,
    input ped_len_t             length_i,
    input fe_t                  result_i,
    input logic                 has_result_i,

    // Trigger watched by the proof
    input logic pick_i
);

  localparam int unsigned CountW = $clog2(ZEROIZE_MAX + 1);

  // --------------------------------------------------------------------------
  // Engine cleared since its last start or mask load
  // --------------------------------------------------------------------------
  logic eng_clean_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_clean_q <= 1'b1;
    end else if (eng_start_i || eng_load_i) begin
      eng_clean_q <= 1'b0;
    end else if (eng_clear_i) begin
      eng_clean_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Hash unit cleared since its last start
  // --------------------------------------------------------------------------
  logic hash_clean_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_clean_q <= 1'b1;
    end else if (hash_start_i) begin
      hash_clean_q <= 1'b0;
    end else if (hash_clear_i) begin
      hash_clean_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Zero points
  // --------------------------------------------------------------------------
  logic abort_event;
  logic operands_zero;
  logic zero_strict;
  logic zero_held;

  logic result_zero;

  assign abort_event = abort_i && job_active_i && !done_take_i;

`ifdef FORMAL
  // The proof reads bit 0 of every 64-bit word and of every 32-bit entropy
  // word, and bits 1:0 of the Z word, whose bit 0 is forced high. Each such
  // bit stands for its word, whose bits share one write enable, one clear and
  // a free data source. The decoder's registers are read whole.
  always_comb begin
    operands_zero = !beat_i[0] && (z_i[1:0] == '0) && !mask_word_i[0] && (chunks_i == '0) &&
        (tails_i == '0) && !commit_i && (length_i == '0);
    result_zero = 1'b1;
    for (int word = 0; word < BLIND_MAX / 32; word++) begin
      for (int base = 0; base < MAX_BASES; base++) begin
        operands_zero &= !rho_i[base][word*32];
      end
    end
    for (int word = 0; word < FE_W / WORD_W; word++) begin
      for (int base = 0; base < MAX_BASES; base++) begin
        operands_zero &= !opl_i[base][word*WORD_W];
      end
      for (int sel = 0; sel < 2; sel++) begin
        operands_zero &= !key_hi_i[sel][word*WORD_W];
      end
      operands_zero &= !pt_i[word*WORD_W];
      result_zero &= !result_i[word*WORD_W];
    end
  end
`else
  assign operands_zero = (beat_i == '0) && (opl_i == '0) && (pt_i == '0) && (key_hi_i == '0) &&
      (z_i == '0) && (rho_i == '0) && (mask_word_i == '0) && (chunks_i == '0) && (tails_i == '0) &&
      !commit_i && (length_i == '0);
  assign result_zero = (result_i == '0);
`endif

  assign zero_strict = idle_i && eng_clean_q && hash_clean_q && operands_zero && result_zero;
  assign zero_held   = idle_i && eng_clean_q && hash_clean_q && operands_zero &&
      (result_zero || has_result_i);

`ifdef FORMAL
  // --------------------------------------------------------------------------
  // One trigger, chosen freely, and the cycles since it
  // --------------------------------------------------------------------------
  logic              watch_q;
  logic              strict_q;
  logic              seen_q;
  logic [CountW-1:0] count_q;
  logic              zero_now;

  assign zero_now = strict_q ? zero_strict : zero_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q  <= 1'b0;
      strict_q <= 1'b0;
      seen_q   <= 1'b0;
      count_q  <= '0;
    end else if (!watch_q) begin
      if (pick_i && (completion_i || abort_event)) begin
        watch_q  <= 1'b1;
        strict_q <= abort_event;
        count_q  <= CountW'(1);
      end
    end else begin
      if (zero_now) begin
        seen_q <= 1'b1;
      end
      if (count_q != CountW'(ZEROIZE_MAX)) begin
        count_q <= count_q + CountW'(1);
      end
    end
  end

  always_comb begin
    if (rst_ni && watch_q && (count_q == CountW'(ZEROIZE_MAX))) begin
      assert (seen_q || zero_now);
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  completion_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      completion_i |-> ##[1:ZEROIZE_MAX] zero_held);
  abort_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_event |-> ##[1:ZEROIZE_MAX] zero_strict);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

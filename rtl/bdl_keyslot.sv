// ============================================================================
// bdl_keyslot.sv : write-only key slots with valid bits
// ============================================================================

module bdl_keyslot
  import bdl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  bdl_key_wr_t                      key_wr_i,
    input  logic        [ NUM_KEYS-1:0]      clear_i,
    input  logic                             clear_all_i,
    output logic        [ NUM_KEYS-1:0]      valid_o,
    input  logic        [NUM_CTX*2-1:0][2:0] rd_slot_i,
    output key_t        [NUM_CTX*2-1:0]      rd_data_o,
    output logic        [NUM_CTX*2-1:0]      rd_valid_o
);

  localparam int unsigned KeyWords = KEY_W / 32;
  localparam int unsigned ReadPorts = NUM_CTX * 2;
  localparam logic [3:0] LastWord = 4'(KeyWords - 1);

  typedef logic [KeyWords-1:0] word_mask_t;

  key_t       [NUM_KEYS-1:0] key_q;
  word_mask_t [NUM_KEYS-1:0] written_q;
  logic       [NUM_KEYS-1:0] valid_q;

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  for (genvar slot = 0; slot < NUM_KEYS; slot++) begin : g_slot
    logic       wipe;
    logic       hit;
    word_mask_t word_bit;
    word_mask_t written_next;
    logic       complete;

    assign wipe         = clear_i[slot] || clear_all_i;
    assign hit          = key_wr_i.valid && (key_wr_i.slot == 3'(slot));
    assign word_bit     = word_mask_t'(1) << key_wr_i.word;
    assign written_next = (key_wr_i.word == '0) ? word_bit : (written_q[slot] | word_bit);
    assign complete     = (key_wr_i.word == LastWord) && (written_next == '1);

    // Clears win over a write in the same cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        key_q[slot]     <= '0;
        written_q[slot] <= '0;
        valid_q[slot]   <= 1'b0;
      end else if (wipe) begin
        key_q[slot]     <= '0;
        written_q[slot] <= '0;
        valid_q[slot]   <= 1'b0;
      end else if (hit) begin
        // Any write that does not complete a key leaves the slot invalid, and
        // a completed key restarts the mask, so a later partial rewrite can
        // never be taken for a whole key.
        key_q[slot][32*key_wr_i.word+:32] <= key_wr_i.data;
        valid_q[slot]                     <= complete;
        written_q[slot]                   <= complete ? '0 : written_next;
      end
    end
  end

  assign valid_o = valid_q;

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------
  // A copy in the cycle of a word-0 write still sees the old valid bit and
  // the old key, because both change at the end of that cycle.
  for (genvar port = 0; port < ReadPorts; port++) begin : g_read
    assign rd_data_o[port]  = key_q[rd_slot_i[port]];
    assign rd_valid_o[port] = valid_q[rd_slot_i[port]];
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Lint takes the reset in disable iff for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  for (genvar slot = 0; slot < NUM_KEYS; slot++) begin : g_assert
    a_valid_restarts_mask :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      valid_q[slot] |-> written_q[slot] == '0
    );

    a_cleared_slot_is_zero :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      clear_i[slot] || clear_all_i |=> !valid_q[slot] && key_q[slot] == '0
    );
  end

  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_wr_i.valid |-> !$isunknown(
      {key_wr_i.slot, key_wr_i.word}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

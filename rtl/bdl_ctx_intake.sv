// ============================================================================
// bdl_ctx_intake.sv : operand, key and entropy intake of a context
// ============================================================================

module bdl_ctx_intake
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT,
    parameter logic CtxId = 1'b0,
    localparam int unsigned KeySelects = 2,
    localparam int unsigned EntropyW = 32
) (
    input  logic                                      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Job
    input  mode_e                                     mode_i,
    input  curve_e                                    curve_i,
    input  base_idx_t                                 num_bases_i,
    input  key_sel_t       [KeySelects-1:0]           key_sel_i,
    input  logic                                      point_i,
    input  logic                                      fetch_i,
    input  logic                                      key_load_i,
    input  logic                                      wipe_i,
    input  logic                                      mask_wipe_i,
    // Operand beats and key slots
    input  bdl_opnd_beat_t                            opnd_i,
    input  logic                                      records_done_i,
    input  key_t           [KeySelects-1:0]           key_data_i,
    input  logic                                      digest_load_i,
    input  key_t                                      digest_i,
    input  logic                                      lanes_load_i,
    input  fe_t            [ MAX_BASES-1:0]           lanes_i,
    // Batch rows
    /* verilator lint_off UNUSEDSIGNAL */  // the port alternates on phase bit 0
    input  phase_t                                    phase_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output bdl_ram_req_t                              ram_req_o,
    output logic                                      rows_in_o,
    // Entropy
    input  logic                                      entropy_valid_i,
    input  logic           [  EntropyW-1:0]           entropy_i,
    output logic                                      entropy_ready_o,
    output logic                                      entropy_in_o,
    // Job secrets
    output fe_t            [ MAX_BASES-1:0]           opl_o,
    output fe_t                                       pt_o,
    output logic           [KeySelects-1:0][FE_W-1:0] key_hi_o,
    output logic           [  EntropyW-1:0]           z_o,
    output rho_t           [ MAX_BASES-1:0]           rho_o,
    output logic           [  EntropyW-1:0]           mask_word_o
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned BeatW = WORD_W;
  localparam int unsigned FeBeats = FE_W / BeatW;
  localparam int unsigned RhoWords = BLIND_MAX / EntropyW;
  localparam int unsigned RhoWordW = $clog2(RhoWords);
  localparam int unsigned ScalarW = $clog2(MAX_BASES);

  typedef logic [5:0] word_count_t;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  fe_t         [ MAX_BASES-1:0]              opl_q;
  fe_t                                       pt_q;
  fe_t         [KeySelects-1:0]              key_hi_q;
  logic        [  EntropyW-1:0]              z_q;
  rho_t        [ MAX_BASES-1:0]              rho_q;
  logic        [  EntropyW-1:0]              mask_word_q;
  word_count_t                               taken_q;
  logic        [   ScalarW-1:0]              rho_scalar_q;
  logic        [  RhoWordW-1:0]              rho_word_q;

  // --------------------------------------------------------------------------
  // Operand beats
  // --------------------------------------------------------------------------
  logic                                      beat_valid_q;
  logic        [BEAT_IDX_W-1:0]              beat_idx_q;
  word_t                                     beat_data_q;
  beat_count_t                               beat_count;
  logic                                      batch;
  logic        [ MAX_BASES-1:0]              keyed;
  logic                                      beat_take;
  logic        [           3:0]              beat_group;
  logic        [           1:0]              beat_word;
  logic        [   FeBeats-1:0]              pt_we;
  logic        [ MAX_BASES-1:0][FeBeats-1:0] opl_we;

  // A beat comes straight from the read data of the bus, late in its cycle,
  // so it is registered before any decode. The ring signals the operand end
  // a cycle after the last beat, so that beat is written in the cycle of the
  // end, before the context counts its operands in. The register holds a
  // secret, and it is zero outside the fetch and after the wipe.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_idx_q   <= '0;
      beat_data_q  <= '0;
    end else if (wipe_i || !fetch_i) begin
      beat_valid_q <= 1'b0;
      beat_idx_q   <= '0;
      beat_data_q  <= '0;
    end else begin
      beat_valid_q <= opnd_i.valid;
      beat_idx_q   <= opnd_i.idx;
      beat_data_q  <= opnd_i.data;
    end
  end

  assign batch      = (mode_i == MODE_BATCH);
  assign beat_count = opnd_beats(mode_i, num_bases_i);
  assign beat_take  = ~batch & beat_valid_q & (beat_count_t'(beat_idx_q) < beat_count);
  assign beat_group = beat_idx_q[5:2];
  assign beat_word  = beat_idx_q[1:0];

  always_comb begin
    keyed = '0;
    for (int k = 0; k < KeySelects; k++) begin
      if (key_sel_i[k].en) begin
        keyed[key_sel_i[k].scalar] = 1'b1;
      end
    end
  end

  always_comb begin
    pt_we  = '0;
    opl_we = '0;
    if (beat_take) begin
      if (point_i) begin
        if (beat_group == 4'd0) begin
          pt_we[beat_word] = 1'b1;
        end else if ((beat_group == 4'd1) && !keyed[0]) begin
          opl_we[0][beat_word] = 1'b1;
        end
      end else if (!keyed[beat_group[2:0]]) begin
        opl_we[beat_group[2:0]][beat_word] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Operand buffer and key copies
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opl_q <= '0;
    end else if (wipe_i) begin
      opl_q <= '0;
    end else begin
      for (int s = 0; s < MAX_BASES; s++) begin
        for (int w = 0; w < FeBeats; w++) begin
          if (opl_we[s][w]) begin
            opl_q[s][w*BeatW+:BeatW] <= beat_data_q;
          end
        end
      end
      if (key_load_i) begin
        for (int k = 0; k < KeySelects; k++) begin
          if (key_sel_i[k].en) begin
            opl_q[key_sel_i[k].scalar] <= key_data_i[k][FE_W-1:0];
          end
        end
      end
      // A HASH digest becomes the 64-byte operand of the reduction
      if (digest_load_i) begin
        opl_q[0] <= digest_i[FE_W-1:0];
        opl_q[1] <= digest_i[KEY_W-1:FE_W];
      end
      // The segment decoder turns the message into the PEDHASH scalars
      if (lanes_load_i) begin
        opl_q <= lanes_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pt_q <= '0;
    end else if (wipe_i) begin
      pt_q <= '0;
    end else begin
      for (int w = 0; w < FeBeats; w++) begin
        if (pt_we[w]) begin
          pt_q[w*BeatW+:BeatW] <= beat_data_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_hi_q <= '0;
    end else if (wipe_i) begin
      key_hi_q <= '0;
    end else if (key_load_i) begin
      for (int k = 0; k < KeySelects; k++) begin
        if (key_sel_i[k].en) begin
          key_hi_q[k] <= key_data_i[k][KEY_W-1:FE_W];
        end
      end
      // The segment bases of a PEDHASH read their high half from this copy
      if (mode_i == MODE_PEDHASH) begin
        key_hi_q[PED_HIGH_SEL] <= curve_cfg(Cfg, curve_i).ped_high;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entropy words
  // --------------------------------------------------------------------------
  // Word 0 is the Z word, then the rho words of each blinded scalar, least
  // significant first, then the mask word of BUILD and VARMUL.
  word_count_t                words;
  word_count_t                rho_end;
  logic        [RhoWordW-1:0] rho_last_word;
  logic                       has_mask_word;
  logic                       entropy_take;
  logic                       z_take;
  logic                       rho_take;
  logic                       mask_take;

  assign words           = entropy_words(Cfg, mode_i, curve_i, num_bases_i);
  assign has_mask_word   = (mode_i == MODE_BUILD) || (mode_i == MODE_VARMUL);
  assign rho_end         = has_mask_word ? words - word_count_t'(1) : words;

  assign entropy_ready_o = fetch_i & (taken_q != words);
  assign entropy_in_o    = (taken_q == words);
  assign entropy_take    = entropy_valid_i & entropy_ready_o;
  assign z_take          = entropy_take & (taken_q == '0);
  assign rho_take        = entropy_take & (taken_q != '0) & (taken_q < rho_end);
  assign mask_take       = entropy_take & has_mask_word & (taken_q == rho_end);

  // Last rho word of the job's curve, selected by constant indices so that
  // the code that names no curve reads no entry past the last curve
  always_comb begin
    rho_last_word = '0;
    for (int c = 0; c < NUM_CURVES; c++) begin
      if (curve_i == curve_e'(c)) begin
        rho_last_word = RhoWordW'((Cfg.curve[c].blind_w >> 5) - 8'd1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q      <= '0;
      rho_scalar_q <= '0;
      rho_word_q   <= '0;
    end else if (wipe_i) begin
      taken_q      <= '0;
      rho_scalar_q <= '0;
      rho_word_q   <= '0;
    end else begin
      if (entropy_take) begin
        taken_q <= taken_q + word_count_t'(1);
      end
      if (rho_take) begin
        rho_word_q <= (rho_word_q == rho_last_word) ? '0 : rho_word_q + RhoWordW'(1);
        if (rho_word_q == rho_last_word) begin
          rho_scalar_q <= rho_scalar_q + ScalarW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_q <= '0;
    end else if (wipe_i) begin
      z_q <= '0;
    end else if (z_take) begin
      z_q <= entropy_i | EntropyW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rho_q <= '0;
    end else if (wipe_i) begin
      rho_q <= '0;
    end else begin
      for (int s = 0; s < MAX_BASES; s++) begin
        for (int w = 0; w < RhoWords; w++) begin
          if (rho_take && (rho_scalar_q == ScalarW'(s)) && (rho_word_q == RhoWordW'(w))) begin
            rho_q[s][w*EntropyW+:EntropyW] <= entropy_i;
          end
        end
      end
    end
  end

  // BUILD hands its masks over with the release at the end of the clearing
  // cycles, so the mask word is cleared at that point and not with the rest.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_word_q <= '0;
    end else if (mask_wipe_i) begin
      mask_word_q <= '0;
    end else if (mask_take) begin
      mask_word_q <= entropy_i;
    end
  end

  // --------------------------------------------------------------------------
  // Batch records
  // --------------------------------------------------------------------------
  // Each half of a record (four beats, little-endian) becomes one row of the
  // batch area. A finished row waits in its own register for the next own
  // port cycle, which comes within two cycles, while the next half collects.
  localparam int unsigned HalfBeats = FE_W / BeatW;
  localparam row_t BatchBase = batch_row(Cfg);

  typedef logic [BASES_W:0] record_t;

  function automatic row_t record_row(input record_t base, input logic half);
    return BatchBase + row_t'(base) * row_t'(BATCH_REC_ROWS) + row_t'(half);
  endfunction

  logic    [(HalfBeats-1)*BeatW-1:0] half_q;
  logic                              row_valid_q;
  row_t                              row_addr_q;
  fe_t                               row_data_q;
  logic                              pad_on_q;
  record_t                           pad_base_q;
  logic                              pad_half_q;
  logic                              record_take;
  logic                              half_last;
  logic                              own_cycle;
  logic                              pad_left;
  logic                              row_write;
  logic                              pad_write;
  record_t                           padded;
  fe_t                               pad_enc;

  assign record_take = batch & beat_valid_q & (beat_count_t'(beat_idx_q) < beat_count);
  assign half_last   = (beat_idx_q[1:0] == 2'd3);
  assign own_cycle   = (phase_i[0] == CtxId);
  assign padded      = batch_padded(num_bases_i);
  assign pad_left    = pad_on_q & (pad_base_q != padded);
  assign row_write   = fetch_i & batch & own_cycle & row_valid_q;
  assign pad_write   = fetch_i & batch & own_cycle & ~row_valid_q & pad_left;

  // Padding encoding: the compressed generator, y with the sign of x on an
  // Edwards curve and x with the parity of y on Pallas
  always_comb begin
    if (curve_cfg(Cfg, curve_i).form == FORM_WEIERSTRASS) begin
      pad_enc = {curve_cfg(Cfg, curve_i).gy[0], curve_cfg(Cfg, curve_i).gx[FE_W-2:0]};
    end else begin
      pad_enc = {curve_cfg(Cfg, curve_i).gx[0], curve_cfg(Cfg, curve_i).gy[FE_W-2:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q      <= '0;
      row_valid_q <= 1'b0;
      row_addr_q  <= '0;
      row_data_q  <= '0;
    end else if (wipe_i) begin
      half_q      <= '0;
      row_valid_q <= 1'b0;
      row_addr_q  <= '0;
      row_data_q  <= '0;
    end else begin
      if (row_write) begin
        row_valid_q <= 1'b0;
        row_addr_q  <= '0;
        row_data_q  <= '0;
      end
      // One compare per held beat, so no write index can leave the register
      for (int unsigned w = 0; w < HalfBeats - 1; w++) begin
        if (record_take && (beat_idx_q[1:0] == 2'(w))) begin
          half_q[w*BeatW+:BeatW] <= beat_data_q;
        end
      end
      if (record_take && half_last) begin
        half_q      <= '0;
        row_valid_q <= 1'b1;
        row_addr_q  <= record_row(record_t'(beat_idx_q[BEAT_IDX_W-1:3]), beat_idx_q[2]);
        row_data_q  <= {beat_data_q, half_q};
      end
    end
  end

  // Padding records n .. padded(n) - 1, after the last record's row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_on_q   <= 1'b0;
      pad_base_q <= '0;
      pad_half_q <= 1'b0;
    end else if (wipe_i) begin
      pad_on_q   <= 1'b0;
      pad_base_q <= '0;
      pad_half_q <= 1'b0;
    end else if (fetch_i && batch && records_done_i) begin
      pad_on_q   <= 1'b1;
      pad_base_q <= record_t'(num_bases_i);
      pad_half_q <= 1'b0;
    end else if (pad_write) begin
      pad_half_q <= ~pad_half_q;
      if (pad_half_q) begin
        pad_base_q <= pad_base_q + record_t'(1);
      end
    end
  end

  always_comb begin
    ram_req_o = '0;
    if (row_write) begin
      ram_req_o.valid = 1'b1;
      ram_req_o.we    = 1'b1;
      ram_req_o.row   = row_addr_q;
      ram_req_o.wdata = row_data_q;
    end else if (pad_write) begin
      ram_req_o.valid = 1'b1;
      ram_req_o.we    = 1'b1;
      ram_req_o.row   = record_row(pad_base_q, pad_half_q);
      ram_req_o.wdata = pad_half_q ? '0 : pad_enc;
    end
  end

  assign rows_in_o   = pad_on_q & ~pad_left & ~row_valid_q;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign opl_o       = opl_q;
  assign pt_o        = pt_q;
  assign key_hi_o    = key_hi_q;
  assign z_o         = z_q;
  assign rho_o       = rho_q;
  assign mask_word_o = mask_word_q;

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_words_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_q <= words);

  a_entropy_in_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entropy_ready_o |-> fetch_i);

  // Nothing is held before the first word of a job
  a_entropy_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entropy_ready_o && (taken_q == '0) |-> (z_q == '0) && (rho_q == '0) && (mask_word_q == '0));

  a_rho_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rho_take |-> (32'(rho_scalar_q) < 32'(blinded_scalars(
      mode_i, num_bases_i
  ))));

  a_digest_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    digest_load_i |-> !key_load_i && !beat_take && (mode_i == MODE_HASH));

  a_lanes_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lanes_load_i |-> !key_load_i && !beat_take && !digest_load_i && (mode_i == MODE_PEDHASH));

  a_wipe_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wipe_i |=> (opl_q == '0) && (pt_q == '0) && (key_hi_q == '0) && (z_q == '0) && (rho_q == '0) &&
               !beat_valid_q && (beat_idx_q == '0) && (beat_data_q == '0));

  a_beat_in_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fetch_i |=> !beat_valid_q && (beat_idx_q == '0) && (beat_data_q == '0));

  // Batch rows
  a_row_own_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_req_o.valid |-> own_cycle && fetch_i);

  a_row_in_area :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_req_o.valid |-> ram_req_o.we && (ram_req_o.row >= BatchBase) &&
                        (32'(ram_req_o.row) < 32'(BatchBase) + BATCH_ROWS));

  // A row is written before the next half completes
  a_row_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_take && half_last |-> !row_valid_q || row_write);

  a_pad_after_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pad_on_q |-> !record_take);

  a_pad_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pad_on_q |-> (pad_base_q <= padded));

  a_batch_wipe_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wipe_i |=> (half_q == '0) && !row_valid_q && (row_data_q == '0) && !pad_on_q);

  a_no_rows_other_modes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !batch |-> !ram_req_o.valid && !pad_on_q);

  a_mask_wipe_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_wipe_i |=> (mask_word_q == '0));
`endif

endmodule

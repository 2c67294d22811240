// ============================================================================
// bdl_zero_eng_env.sv : proof environment of the engine zeroization
// ============================================================================

// The multipliers, the microcode ROM, the table RAM, the slot scheduler and
// the context are free inputs, held only to the rules below. The rho words,
// the mask word and the slot masks are free in every cycle. The checker is
// bound in by bdl_zero_eng_bind.sv.
module bdl_zero_eng_env
  import bdl_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              start_i,
    input mode_e                             mode_i,
    input curve_e                            curve_i,
    input logic         [          3:0]      num_bases_i,
    input logic         [MAX_BASES-1:0][2:0] slots_i,
    input logic         [          2:0]      build_slot_i,
    input fe_t          [MAX_BASES-1:0]      opl_i,
    input fe_t          [MAX_BASES-1:0]      oph_i,
    input fe_t                               pt_i,
    input fe_t                               z_i,
    input rho_t         [MAX_BASES-1:0]      rho_i,
    input logic         [         31:0]      mask_word_i,
    input logic                              mask_load_i,
    input table_mask_t  [MAX_BASES-1:0]      masks_i,
    input logic                              mask_check_i,
    input logic                              clear_i,
    input logic                              abort_i,
    input logic                              issue_i,
    input bdl_mul_rsp_t                      mul_rsp_i,
    input phase_t                            phase_i,
    input bdl_ram_rsp_t                      ram_rsp_i,
    input uop_t                              rom_word_i,
    input bdl_sb_req_t                       rom_sb_i,
    input logic                              rom_illegal_i
);

  bdl_sb_req_t  sb;
  bdl_mul_req_t mul;

  bdl_engine u_eng (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .mode_i       (mode_i),
      .curve_i      (curve_i),
      .num_bases_i  (num_bases_i),
      .slots_i      (slots_i),
      .build_slot_i (build_slot_i),
      .opl_i        (opl_i),
      .oph_i        (oph_i),
      .pt_i         (pt_i),
      .z_i          (z_i),
      .rho_i        (rho_i),
      .mask_word_i  (mask_word_i),
      .mask_load_i  (mask_load_i),
      .masks_i      (masks_i),
      .mask_check_i (mask_check_i),
      .clear_i      (clear_i),
      .kill_i       (abort_i),
      .abort_i      (abort_i),
      .busy_o       (),
      .done_o       (),
      .invalid_o    (),
      .fault_o      (),
      .result_o     (),
      .result_we_o  (),
      .build_ok_o   (),
      .mask_fault_o (),
      .mask_bad_o   (),
      .sb_o         (sb),
      .eb_busy_o    (),
      .ram_busy_o   (),
      .issue_i      (issue_i),
      .mul_o        (mul),
      .mul_rsp_i    (mul_rsp_i),
      .phase_i      (phase_i),
      .ram_req_o    (),
      .ram_rsp_i    (ram_rsp_i),
      .cycles_o     (),
      .rom_addr_o   (),
      .rom_word_i   (rom_word_i),
      .rom_sb_i     (rom_sb_i),
      .rom_illegal_i(rom_illegal_i)
  );

  // --------------------------------------------------------------------------
  // Reset once at the start
  // --------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started);
  end

  // --------------------------------------------------------------------------
  // Context and scheduler rules
  // --------------------------------------------------------------------------
  // The context clears the engine in the last cycle of its abort window and
  // starts it only outside that window. The scheduler issues a valid word only.
  always_comb begin
    if (clear_i) begin
      assume (abort_i);
    end
    if (start_i) begin
      assume (!abort_i);
    end
    if (issue_i) begin
      assume (sb.valid);
    end
  end

  // --------------------------------------------------------------------------
  // Multiplier rule
  // --------------------------------------------------------------------------
  // A product of this context can return only if it was taken since the last
  // kill and no kill has come since. The kill is the abort window, and a kill
  // in the cycle of a response does not stop that response.
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= !abort_i && (live_q || (mul.valid && issue_i));
    end
  end

  always_comb begin
    if (mul_rsp_i.valid) begin
      assume (live_q);
    end
  end

  // Induction helper: a cleared engine has no product in flight
  always_comb begin
    if (rst_ni && u_eng.u_zero_eng_chk.clean_q) begin
      assert (!live_q);
    end
  end

endmodule

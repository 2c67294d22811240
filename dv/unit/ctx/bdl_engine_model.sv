// ============================================================================
// bdl_engine_model.sv : behavioural engine for the context testbench
// ============================================================================

module bdl_engine
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT,
    parameter logic CtxId = 1'b0,
    localparam int unsigned PcW = 12
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  mode_e                       mode_i,
    input  curve_e                      curve_i,
    input  base_idx_t                   num_bases_i,
    input  logic         [    7:0][2:0] slots_i,
    input  logic         [    2:0]      build_slot_i,
    input  fe_t          [    7:0]      opl_i,
    input  fe_t          [    7:0]      oph_i,
    input  fe_t                         pt_i,
    input  fe_t                         z_i,
    input  rho_t         [    7:0]      rho_i,
    input  logic         [   31:0]      mask_word_i,
    input  logic                        mask_load_i,
    input  table_mask_t  [    7:0]      masks_i,
    input  logic                        mask_check_i,
    input  logic                        clear_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the model returns no products
    input  logic                        kill_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        abort_i,
    output logic                        busy_o,
    output logic                        done_o,
    output logic                        invalid_o,
    output logic                        mismatch_o,
    output base_idx_t                   first_index_o,
    output logic                        fault_o,
    output fe_t                         result_o,
    output logic                        result_we_o,
    output logic                        build_ok_o,
    output logic                        mask_fault_o,
    output logic         [    7:0]      mask_bad_o,
    output bdl_sb_req_t                 sb_o,
    output logic                        eb_busy_o,
    output logic                        ram_busy_o,
    input  logic                        issue_i,
    output bdl_mul_req_t                mul_o,
    input  bdl_mul_rsp_t                mul_rsp_i,
    input  phase_t                      phase_i,
    output bdl_ram_req_t                ram_req_o,
    input  bdl_ram_rsp_t                ram_rsp_i,
    output logic         [   31:0]      cycles_o,
    output logic         [PcW-1:0]      rom_addr_o,
    input  uop_t                        rom_word_i,
    input  bdl_sb_req_t                 rom_sb_i,
    input  logic                        rom_illegal_i
);

  // --------------------------------------------------------------------------
  // Controls, written by the testbench
  // --------------------------------------------------------------------------
  int unsigned        latency = 40;
  int unsigned        result_at = 30;
  int unsigned        fault_at = 0;
  bit                 invalid = 1'b0;
  bit                 mismatch = 1'b0;
  base_idx_t          first_index = '1;
  bit                 build_ok = 1'b1;
  bit                 fault_now = 1'b0;
  // A mask fault this many cycles after the mask load, flagging these bases,
  // if the context has the check on by then
  int unsigned        mask_fault_after = 0;
  // A mask fault in the routine, at this count
  int unsigned        mask_fault_at = 0;
  logic        [ 7:0] mask_bad_bases = '0;

  // --------------------------------------------------------------------------
  // Observations, read by the testbench
  // --------------------------------------------------------------------------
  int unsigned        starts;
  int unsigned        clears;
  int unsigned        aborts;
  int unsigned        bad_starts;
  int unsigned        param_changes;
  mode_e              snap_mode;
  curve_e             snap_curve;
  fe_t         [ 7:0] snap_opl;
  fe_t         [ 7:0] snap_oph;
  fe_t                snap_pt;
  fe_t                snap_z;
  rho_t        [ 7:0] snap_rho;
  logic        [31:0] snap_mask_word;
  int unsigned        mask_loads;
  table_mask_t [ 7:0] snap_masks;

  // Routine state
  logic               running;
  int unsigned        count;
  fe_t                run_result;

  // --------------------------------------------------------------------------
  // Mask copies and their check, sticky until the clear
  // --------------------------------------------------------------------------
  logic               loaded;
  int unsigned        since_load;
  logic               mask_fault_q;
  logic        [ 7:0] mask_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded       <= 1'b0;
      since_load   <= 0;
      mask_fault_q <= 1'b0;
      mask_bad_q   <= '0;
      mask_loads   <= 0;
      snap_masks   <= '0;
    end else if (clear_i) begin
      loaded       <= 1'b0;
      since_load   <= 0;
      mask_fault_q <= 1'b0;
      mask_bad_q   <= '0;
    end else begin
      if (mask_load_i) begin
        loaded     <= 1'b1;
        since_load <= 1;
        mask_loads <= mask_loads + 1;
        snap_masks <= masks_i;
      end else if (loaded) begin
        since_load <= since_load + 1;
      end
      if ((loaded && mask_check_i && mask_fault_after != 0 && since_load == mask_fault_after) ||
          (running && mask_fault_at != 0 && count == mask_fault_at)) begin
        mask_fault_q <= 1'b1;
        mask_bad_q   <= mask_bad_bases;
      end
    end
  end

  assign mask_fault_o = mask_fault_q;
  assign mask_bad_o   = mask_bad_q;

  // --------------------------------------------------------------------------
  // Routine model
  // --------------------------------------------------------------------------
  // The result is a plain sum of the operands, so the testbench can check the
  // operand layout end to end.
  function automatic fe_t model_result(input fe_t [7:0] opl, input fe_t [7:0] oph, input fe_t pt,
                                       input fe_t z);
    fe_t sum;
    sum = pt + z;
    for (int s = 0; s < 8; s++) begin
      sum = sum + (opl[s] ^ {opl[s][127:0], opl[s][255:128]}) + oph[s];
    end
    return sum;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running        <= 1'b0;
      count          <= 0;
      run_result     <= '0;
      starts         <= 0;
      clears         <= 0;
      aborts         <= 0;
      bad_starts     <= 0;
      snap_mode      <= MODE_COMMIT2;
      snap_curve     <= CURVE_ED25519;
      snap_opl       <= '0;
      snap_oph       <= '0;
      snap_pt        <= '0;
      snap_z         <= '0;
      snap_rho       <= '0;
      snap_mask_word <= '0;
    end else begin
      if (start_i) begin
        running        <= 1'b1;
        count          <= 1;
        starts         <= starts + 1;
        snap_mode      <= mode_i;
        snap_curve     <= curve_i;
        snap_opl       <= opl_i;
        snap_oph       <= oph_i;
        snap_pt        <= pt_i;
        snap_z         <= z_i;
        snap_rho       <= rho_i;
        snap_mask_word <= mask_word_i;
        run_result     <= model_result(opl_i, oph_i, pt_i, z_i);
        if (phase_i != '0 || running) begin
          bad_starts <= bad_starts + 1;
        end
      end else if (running) begin
        if (!done_o) begin
          count <= count + 1;
        end
        if (abort_i || done_o || ((fault_o || mask_fault_o) && count < latency)) begin
          running <= 1'b0;
        end
      end
      if (abort_i && running) begin
        aborts <= aborts + 1;
      end
      if (clear_i) begin
        clears     <= clears + 1;
        run_result <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_changes <= 0;
    end else if (running && !start_i) begin
      if (!$stable(
              mode_i
          ) || !$stable(
              curve_i
          ) || !$stable(
              num_bases_i
          ) || !$stable(
              slots_i
          ) || !$stable(
              build_slot_i
          ) || !$stable(
              opl_i
          ) || !$stable(
              oph_i
          ) || !$stable(
              pt_i
          ) || !$stable(
              z_i
          ) || !$stable(
              rho_i
          ) || !$stable(
              mask_word_i
          )) begin
        param_changes <= param_changes + 1;
      end
    end
  end

  assign busy_o        = running;
  assign done_o        = running && !abort_i && (count == latency);
  assign invalid_o     = done_o && invalid;
  assign mismatch_o    = done_o && mismatch;
  assign first_index_o = first_index;
  assign build_ok_o    = done_o && build_ok;
  assign fault_o       = fault_now || (running && (fault_at != 0) && (count == fault_at));
  assign result_we_o   = running && (count == result_at);
  assign result_o      = result_we_o ? run_result : '0;
  assign cycles_o      = count;

  // Unused side of the engine
  assign sb_o          = '0;
  assign eb_busy_o     = 1'b0;
  assign ram_busy_o    = 1'b0;
  assign mul_o         = '0;
  assign ram_req_o     = '0;
  assign rom_addr_o    = '0;

endmodule

// ============================================================================
// bdl_engine_free.sv : engine with free outputs for the context proof
// ============================================================================

// Stands in for bdl_engine in the context zeroization proof. Every output
// comes from an input of the proof environment, free in every cycle. An
// undriven output would not do, because each reader of it could get a free
// value of its own.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module bdl_engine
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT,
    parameter logic CtxId = 1'b0,
    localparam int unsigned PcW = UCODE_AW
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  mode_e                             mode_i,
    input  curve_e                            curve_i,
    input  base_idx_t                         num_bases_i,
    input  logic         [MAX_BASES-1:0][2:0] slots_i,
    input  logic         [          2:0]      build_slot_i,
    input  fe_t          [MAX_BASES-1:0]      opl_i,
    input  fe_t          [MAX_BASES-1:0]      oph_i,
    input  fe_t                               pt_i,
    input  fe_t                               z_i,
    input  rho_t         [MAX_BASES-1:0]      rho_i,
    input  logic         [         31:0]      mask_word_i,
    input  logic                              mask_load_i,
    input  table_mask_t  [MAX_BASES-1:0]      masks_i,
    input  logic                              mask_check_i,
    input  logic                              clear_i,
    input  logic                              kill_i,
    input  logic                              abort_i,
    output logic                              busy_o,
    output logic                              done_o,
    output logic                              invalid_o,
    output logic                              mismatch_o,
    output base_idx_t                         first_index_o,
    output logic                              fault_o,
    output fe_t                               result_o,
    output logic                              result_we_o,
    output logic                              build_ok_o,
    output logic                              mask_fault_o,
    output logic         [MAX_BASES-1:0]      mask_bad_o,
    output bdl_sb_req_t                       sb_o,
    output logic                              eb_busy_o,
    output logic                              ram_busy_o,
    input  logic                              issue_i,
    output bdl_mul_req_t                      mul_o,
    input  bdl_mul_rsp_t                      mul_rsp_i,
    input  phase_t                            phase_i,
    output bdl_ram_req_t                      ram_req_o,
    input  bdl_ram_rsp_t                      ram_rsp_i,
    output logic         [         31:0]      cycles_o,
    output logic         [      PcW-1:0]      rom_addr_o,
    input  uop_t                              rom_word_i,
    input  bdl_sb_req_t                       rom_sb_i,
    input  logic                              rom_illegal_i
);

  assign busy_o       = bdl_zero_ctx_env.eng_busy_i;
  assign done_o       = bdl_zero_ctx_env.eng_done_i;
  assign invalid_o    = bdl_zero_ctx_env.eng_invalid_i;
  assign mismatch_o   = bdl_zero_ctx_env.eng_mismatch_i;
  assign first_index_o = bdl_zero_ctx_env.eng_first_index_i;
  assign fault_o      = bdl_zero_ctx_env.eng_fault_i;
  assign result_o     = bdl_zero_ctx_env.eng_result_i;
  assign result_we_o  = bdl_zero_ctx_env.eng_result_we_i;
  assign build_ok_o   = bdl_zero_ctx_env.eng_build_ok_i;
  assign mask_fault_o = bdl_zero_ctx_env.eng_mask_fault_i;
  assign mask_bad_o   = bdl_zero_ctx_env.eng_mask_bad_i;
  assign sb_o         = bdl_zero_ctx_env.eng_sb_i;
  assign eb_busy_o    = bdl_zero_ctx_env.eng_eb_busy_i;
  assign ram_busy_o   = bdl_zero_ctx_env.eng_ram_busy_i;
  assign mul_o        = bdl_zero_ctx_env.eng_mul_i;
  assign ram_req_o    = bdl_zero_ctx_env.eng_ram_req_i;
  assign cycles_o     = bdl_zero_ctx_env.eng_cycles_i;
  assign rom_addr_o   = bdl_zero_ctx_env.eng_rom_addr_i;

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */

// ============================================================================
// bdl_zero_eng_bind.sv : engine zeroization checker binding
// ============================================================================

bind bdl_engine bdl_zero_eng_chk u_zero_eng_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_i(clear_i),
    .start_i(start_i),
    .load_i(mask_load_i),
    .busy_i(busy_o),
    .bank_zero_i((u_frf.bank_q == '0) && (u_frf.flight_q == '0) && (u_frf.mul_we_q == '0)),
    .eb_zero_i((u_frf.eb_q == '0) && !u_frf.eb_cur_q),
    .alu_zero_i   ((u_frf.u_alu.stage_q == '0) && (u_frf.u_alu.flags_q == '0) &&
                   (u_frf.u_alu.digits_q == '0)),
    .scalar_zero_i((u_scalar.scalar_q == '0) && (u_scalar.rho_q == '0) && (u_scalar.key_q == '0) &&
                   (u_scalar.sum_q == '0) && (u_scalar.carry_q == '0) &&
                   (u_scalar.word_carry_q == '0) && (u_scalar.step_q == '0) &&
                   (u_scalar.blind_idx_q == '0)),
    .mask_zero_i  ((u_scalar.masks_q == '0) && (u_scalar.var_mask_q == '0) &&
                   !u_scalar.var_parity_q && (u_scalar.mask_bad_q == '0) &&
                   !u_scalar.var_mask_bad_q),
    .tbuild_zero_i(!u_tbuild.failed_q && !u_tbuild.fault_q),
    .memop_zero_i ((u_memop.data_q == '0) && (u_memop.row_q == '0) && (u_memop.left_q == '0) &&
                   (u_memop.flight_q == '0) && !u_memop.zero_wr_q),
    .result_zero_i((result_q == '0) && !verdict_q)
);

// ============================================================================
// bdl_engine.sv : compute engine of one context
// ============================================================================

module bdl_engine
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT,
    parameter logic CtxId = 1'b0,
    localparam int unsigned PcW = UCODE_AW
) (
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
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
    /* verilator lint_off UNUSEDSIGNAL */  // bits 31:20 of the mask word are unused
    input  logic         [         31:0]      mask_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned NumCounters = 3;
  localparam int unsigned CountW = 8;
  localparam int unsigned ScalarIdxW = $clog2(MAX_BASES);
  localparam int unsigned DigitW = 4;
  localparam int unsigned CoordIdxW = $clog2(EB_COORDS);
  localparam int unsigned GroupIdxW = $clog2(SPREAD_GROUPS);
  localparam int unsigned GroupLenW = 3;
  localparam int unsigned TbIdxW = 5;
  localparam int unsigned ParamW = 7;
  localparam int unsigned WindowW = 6;
  localparam int unsigned MaskWordW = COMB_TABLES * MASK_W;
  localparam int unsigned MulSrcCopies = FE_W / WORD_W;

  // k and l windows per group of the spread, per curve code. Pallas spreads
  // no windows over groups and has no l chain, so both of its entries are 0,
  // as are those of code 3, which names no curve. Its k windows are then
  // indexed by [loop 2] + imm alone.
  localparam logic [3:0][GroupLenW-1:0] KGroup = '{
      GroupLenW'(0),
      GroupLenW'(0),
      GroupLenW'(var_windows(Cfg, CURVE_JUBJUB) / SPREAD_GROUPS),
      GroupLenW'(var_windows(Cfg, CURVE_ED25519) / SPREAD_GROUPS)
  };
  localparam logic [3:0][GroupLenW-1:0] LGroup = '{
      GroupLenW'(0),
      GroupLenW'(0),
      GroupLenW'(bdl_ucode_pkg::L_GROUP_JUBJUB),
      GroupLenW'(bdl_ucode_pkg::L_GROUP_ED25519)
  };

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  uop_mul_t mul;
  src_t [MulSrcCopies-1:0] mul_a_copy;
  src_t [MulSrcCopies-1:0] mul_b_copy;
  uop_alu_t alu;
  bdl_sb_req_t sb;
  /* verilator lint_off UNUSEDSIGNAL */  // the high bits only count loops
  logic [NumCounters-1:0][CountW-1:0] loop_cnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic seq_fault;
  logic [PcW-1:0] entry;
  base_idx_t batch_base;

  assign entry = bdl_ucode_pkg::entry(mode_i, curve_i);

  bdl_pseq #(
      .MulSrcCopies(MulSrcCopies)
  ) u_pseq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .entry_i      (entry),
      .num_bases_i  (num_bases_i),
      .abort_i      (abort_i),
      .issue_i      (issue_i),
      .rom_addr_o   (rom_addr_o),
      .rom_word_i   (rom_word_i),
      .rom_sb_i     (rom_sb_i),
      .rom_illegal_i(rom_illegal_i),
      .mul_o        (mul),
      .mul_a_copy_o (mul_a_copy),
      .mul_b_copy_o (mul_b_copy),
      .alu_o        (alu),
      .sb_o         (sb),
      .loop_cnt_o   (loop_cnt),
      .base_o       (batch_base),
      .busy_o       (busy_o),
      .done_o       (done_o),
      .fault_o      (seq_fault)
  );

  assign sb_o = sb;

  // --------------------------------------------------------------------------
  // Word decode
  // --------------------------------------------------------------------------
  logic [CountW-1:0] column;
  amode_e amode;
  logic [ScalarIdxW-1:0] base;
  logic issue_scl;
  logic issue_res;
  logic issue_verd;
  logic issue_tb;
  logic issue_blind;
  logic issue_dig;
  logic issue_mem;
  logic mem_write;
  logic [NUM_FLAGS-1:0] flags;
  logic flag;
  verd_kind_e verd_kind;
  base_idx_t batch_index;

  assign column      = loop_cnt[0];
  assign base        = loop_cnt[1][ScalarIdxW-1:0];
  assign issue_scl   = issue_i && (alu.op == S_SCL);
  assign issue_res   = issue_i && (alu.op == S_RES);
  assign issue_verd  = issue_i && (alu.op == S_VERD);
  assign issue_tb    = issue_i && (alu.op == S_TB);
  assign issue_blind = issue_i && (alu.op == S_BLND);
  assign issue_dig   = issue_i && (alu.op == S_DIG);
  assign mem_write   = (alu.op == M_WR);
  assign issue_mem   = issue_i && ((alu.op == M_RD) || mem_write);
  assign flag        = flags[alu.flag];
  assign amode       = amode_e'(alu.imm[IMM_W-1:IMM_W-3]);
  assign verd_kind   = verd_kind_e'(alu.imm[1:0]);
  assign batch_index = batch_base + base_idx_t'(alu.imm[8:7]);

  // --------------------------------------------------------------------------
  // Curve of the running job
  // --------------------------------------------------------------------------
  // The ALU and the modulus select take the curve from a register of their
  // own, loaded at the start. The job register fans out over the whole
  // context, and its curve bit came too late for the multiplier port. The
  // operand network holds the constants of the job curve in registers.
  curve_e run_curve_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_curve_q <= CURVE_ED25519;
    end else if (start_i) begin
      run_curve_q <= curve_i;
    end
  end

  // --------------------------------------------------------------------------
  // Register bank and ALU
  // --------------------------------------------------------------------------
  fe_t mul_a;
  fe_t mul_b;
  fe_t alu_a;
  logic [DigitW-1:0] digit0;
  logic dig_sign;
  logic [DigitW-1:0] dig_abs;
  logic tb_flag;
  logic eb_we;
  logic eb_half;
  logic [CoordIdxW-1:0] eb_coord;
  fe_t eb_data;
  logic eb_cur;

  // The flag of S_TB and the comb negate flag reach their flag register on
  // the digit-sign input, which only S_DIG and S_TB sample.
  dig_kind_e dig_kind;
  logic comb_neg;
  logic frf_sign;
  logic [DigitW-1:0] frf_abs;

  assign dig_kind = dig_kind_e'(alu.imm[9:8]);

  always_comb begin
    frf_sign = dig_sign;
    frf_abs  = dig_abs;
    if (alu.op == S_TB) begin
      frf_sign = tb_flag;
    end else if (dig_kind == DIG_COMB) begin
      frf_sign = comb_neg;
      frf_abs  = '0;
    end
  end

  bdl_frf #(
      .Cfg         (Cfg),
      .MulSrcCopies(MulSrcCopies)
  ) u_frf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .kill_i      (kill_i),
      .curve_i     (run_curve_q),
      .job_curve_i (curve_i),
      .issue_i     (issue_i),
      .mul_i       (mul),
      .mul_a_copy_i(mul_a_copy),
      .mul_b_copy_i(mul_b_copy),
      .alu_i       (alu),
      .base_i      (base),
      .opl_i       (opl_i),
      .oph_i       (oph_i),
      .pt_i        (pt_i),
      .z_i         (z_i),
      .mul_a_o     (mul_a),
      .mul_b_o     (mul_b),
      .mul_rsp_i   (mul_rsp_i),
      .alu_a_o     (alu_a),
      .flags_o     (flags),
      .digit0_o    (digit0),
      .dig_sign_i  (frf_sign),
      .dig_abs_i   (frf_abs),
      .eb_we_i     (eb_we),
      .eb_half_i   (eb_half),
      .eb_coord_i  (eb_coord),
      .eb_data_i   (eb_data),
      .eb_cur_o    (eb_cur)
  );

  always_comb begin
    mul_o         = '0;
    mul_o.valid   = sb.valid && mul.en;
    mul_o.mod_sel = mod_sel(mul.order, run_curve_q);
    mul_o.a       = mul_a;
    mul_o.b       = mul_b;
    mul_o.tag.ctx = CtxId;
    mul_o.tag.dst = mul.dst;
  end

  // --------------------------------------------------------------------------
  // Scalar unit
  // --------------------------------------------------------------------------
  // AM_COMB and the comb sign of S_DIG name base and table alike, and a
  // window digit has index [loop 0] * group + [loop 2] + imm[6:0].
  logic [ScalarIdxW-1:0] scalar_idx;
  logic [ScalarIdxW-1:0] comb_base;
  logic [MASK_W-1:0] comb_pos;
  logic [GroupLenW-1:0] dig_group;
  logic [WINDOW_W-1:0] dig_idx;
  logic blind_busy;
  logic [MAX_BASES-1:0] mask_bad;
  logic var_mask_bad;
  logic [VAR_MASK_W-1:0] var_mask;

  assign scalar_idx = alu.imm[3] ? base : alu.imm[ScalarIdxW-1:0];
  assign comb_base = alu.imm[5] ? base : alu.imm[4:2];
  assign dig_group = (dig_kind == DIG_K) ? KGroup[curve_i] : LGroup[curve_i];
  assign dig_idx    = WINDOW_W'(column[GroupIdxW-1:0]) * WINDOW_W'(dig_group) +
      WINDOW_W'(loop_cnt[2]) + WINDOW_W'(alu.imm[WINDOW_W-1:0]);
  assign var_mask = (mode_i == MODE_VARMUL) ? mask_word_i[VAR_MASK_W-1:0] : '0;

  bdl_scalar #(
      .Cfg(Cfg)
  ) u_scalar (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .curve_i        (curve_i),
      .we_i           (issue_scl),
      .wr_idx_i       (scalar_idx),
      .wr_data_i      (alu_a),
      .rho_i          (rho_i),
      .blind_i        (issue_blind),
      .blind_idx_i    (scalar_idx),
      .blind_busy_o   (blind_busy),
      .mask_load_i    (mask_load_i),
      .masks_i        (masks_i),
      .mask_check_i   (mask_check_i),
      .var_mask_load_i(start_i),
      .var_mask_i     (var_mask),
      .mask_bad_o     (mask_bad),
      .var_mask_bad_o (var_mask_bad),
      .comb_base_i    (comb_base),
      .comb_table_i   (alu.imm[1:0]),
      .comb_column_i  (column[COL_W-1:0]),
      .comb_pos_o     (comb_pos),
      .comb_neg_o     (comb_neg),
      .dig_idx_i      (dig_idx),
      .dig_order_i    (dig_kind == DIG_L),
      .dig_sign_o     (dig_sign),
      .dig_abs_o      (dig_abs)
  );

  assign mask_bad_o   = mask_bad;
  assign mask_fault_o = (|mask_bad) || var_mask_bad;

  // --------------------------------------------------------------------------
  // Table builder
  // --------------------------------------------------------------------------
  row_t tb_row;
  logic tb_quad;
  logic tb_fault;

  bdl_tbuild #(
      .Cfg  (Cfg),
      .CtxId(CtxId)
  ) u_tbuild (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .start_i     (start_i),
      .build_slot_i(build_slot_i),
      .masks_i     (mask_word_i[MaskWordW-1:0]),
      .column_i    (column[TbIdxW-1:0]),
      .table_i     (loop_cnt[1][TbIdxW-1:0]),
      .kind_i      (alu.imm[7:2]),
      .coord_i     (alu.imm[1:0]),
      .write_i     (mem_write),
      .row_o       (tb_row),
      .quad_o      (tb_quad),
      .step_i      (issue_tb),
      .action_i    (alu.imm[1:0]),
      .source_i    (alu.imm[7:2]),
      .flag_i      (flag),
      .flag_o      (tb_flag),
      .build_ok_o  (build_ok_o),
      .fault_o     (tb_fault)
  );

  // --------------------------------------------------------------------------
  // Memory-op unit
  // --------------------------------------------------------------------------
  logic mem_fault;

  bdl_memop #(
      .Cfg  (Cfg),
      .CtxId(CtxId)
  ) u_memop (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .phase_i   (phase_i),
      .req_i     (issue_mem),
      .write_i   (mem_write),
      .amode_i   (amode),
      .param_i   (alu.imm[ParamW-1:0]),
      .slots_i   (slots_i),
      .base_i    (comb_base),
      .record_i  (batch_index),
      .window_i  (column[WindowW-1:0]),
      .comb_idx_i(comb_pos),
      .digit_i   (digit0),
      .tb_row_i  (tb_row),
      .tb_quad_i (tb_quad),
      .wdata_i   (alu_a),
      .eb_cur_i  (eb_cur),
      .ram_req_o (ram_req_o),
      .ram_rsp_i (ram_rsp_i),
      .eb_we_o   (eb_we),
      .eb_half_o (eb_half),
      .eb_coord_o(eb_coord),
      .eb_data_o (eb_data),
      .ram_busy_o(ram_busy_o),
      .eb_busy_o (eb_busy_o),
      .fault_o   (mem_fault)
  );

  // --------------------------------------------------------------------------
  // Result, verdict and cycle count
  // --------------------------------------------------------------------------
  fe_t result_q;
  fe_t result_d;
  logic verdict_q;
  logic mismatch_q;
  base_idx_t first_index_q;
  logic [31:0] cycles_q;
  logic verd_invalid;
  logic verd_mismatch;
  logic verd_base;

  assign result_d      = {flag, alu_a[FE_W-2:0]};
  assign verd_invalid  = issue_verd && flag && (verd_kind inside {VERD_POINT, VERD_BASE});
  assign verd_mismatch = issue_verd && flag && (verd_kind == VERD_MISMATCH);
  assign verd_base     = issue_verd && flag && (verd_kind == VERD_BASE);

  // No rejected base reads as index 127
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q      <= '0;
      verdict_q     <= 1'b0;
      mismatch_q    <= 1'b0;
      first_index_q <= '1;
    end else if (clear_i) begin
      result_q      <= '0;
      verdict_q     <= 1'b0;
      mismatch_q    <= 1'b0;
      first_index_q <= '1;
    end else begin
      if (issue_res) begin
        result_q <= result_d;
      end
      if (start_i) begin
        verdict_q     <= 1'b0;
        mismatch_q    <= 1'b0;
        first_index_q <= '1;
      end else begin
        if (verd_invalid) begin
          verdict_q <= 1'b1;
        end
        if (verd_mismatch) begin
          mismatch_q <= 1'b1;
        end
        if (verd_base && batch_index < first_index_q) begin
          first_index_q <= batch_index;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
    end else if (start_i) begin
      cycles_q <= 32'd1;
    end else if (busy_o && !done_o) begin
      cycles_q <= cycles_q + 32'd1;
    end
  end

  // The value written shows in the cycle of its S_RES, so a buffer that
  // samples on result_we_o takes the new value.
  assign result_o      = issue_res ? result_d : result_q;
  assign result_we_o   = issue_res;
  assign invalid_o     = verdict_q;
  assign mismatch_o    = mismatch_q;
  assign first_index_o = first_index_q;
  assign fault_o       = seq_fault || tb_fault || mem_fault;
  assign cycles_o      = cycles_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_run_curve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> run_curve_q == curve_i)
  else $error("curve register out of step with the job");

  // The ring refuses every mode that a curve has no routine for
  a_curve_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> curve_mode_ok(
      mode_i, curve_i
  ))
  else $error("routine started for a mode that the curve does not run");

  a_run_consts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> u_frf.const_q == curve_consts(
      Cfg, run_curve_q
  ))
  else $error("constant registers out of step with the curve register");

  a_zeroized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> result_q == '0 && !verdict_q && !mismatch_q && first_index_q == '1)
  else $error("result or verdict survives clear");

  // The job's end is decided from the verdict, so every S_VERD of a routine
  // must come before its S_RES.
  logic result_issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_issued_q <= 1'b0;
    end else if (start_i || clear_i) begin
      result_issued_q <= 1'b0;
    end else if (issue_res) begin
      result_issued_q <= 1'b1;
    end
  end

  a_verdict_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_verd |-> !result_issued_q)
  else $error("verdict after the result");

  a_tb_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_mem && amode == AM_TB |-> (alu.imm[7:5] == 3'd0 && alu.imm[4:2] <= 3'd5) ||
      (alu.imm[7:5] == 3'd1 && 32'(alu.imm[4:2]) < COMB_TEETH) ||
      (alu.imm[7:5] == 3'd2 && 32'(alu.imm[4:2]) < COMB_TEETH - 1))
  else $error("undefined table-builder address kind");

  a_dig_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_dig |-> alu.imm[9:8] != 2'd3)
  else $error("undefined digit kind");

  // The schedule keeps every read of a blinded scalar, and the next start,
  // past the end of the running blinding.
  a_blind_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_dig && dig_kind != DIG_L) || (issue_mem && amode == AM_COMB) || issue_blind |->
      !blind_busy)
  else $error("scalar unit used while a blinding runs");

  a_comb_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_dig && dig_kind == DIG_COMB) || (issue_mem && amode == AM_COMB) |->
      32'(column) < comb_cols(
      Cfg, curve_i
  ))
  else $error("comb column out of range");

  a_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_dig && dig_kind == DIG_K |-> 32'(dig_idx) < var_windows(
      Cfg, curve_i
  ))
  else $error("window index out of range");

  a_order_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_dig && dig_kind == DIG_L |-> 32'(dig_idx) < L_WINDOWS)
  else $error("window index of l out of range");

  // Batch records, windows and verdicts
  logic batch_use;

  assign batch_use = (issue_mem && amode inside {AM_BAT, AM_BDIG}) ||
      (issue_verd && verd_kind == VERD_BASE);

  a_verd_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_verd |-> verd_kind inside {VERD_POINT, VERD_MISMATCH, VERD_BASE})
  else $error("undefined verdict kind");

  a_batch_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      batch_use || (issue_verd && verd_kind == VERD_MISMATCH) |-> mode_i == MODE_BATCH)
  else $error("batch operation outside a BATCH job");

  a_batch_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      batch_use |-> 32'(batch_base) + 32'(alu.imm[8:7]) < 32'(batch_padded(
      num_bases_i
  )))
  else $error("batch base index beyond the padded base count");

  a_bdig_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_mem && amode == AM_BDIG |-> !mem_write)
  else $error("M_WR with AM_BDIG");

  a_bdig_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_mem && amode == AM_BDIG |-> 32'(column) < BATCH_MAX)
  else $error("Booth window beyond 63");

  a_first_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_index_q != '1 |-> verdict_q && 32'(first_index_q) < BATCH_MAX)
  else $error("first rejected index without an invalid verdict");

`endif

endmodule

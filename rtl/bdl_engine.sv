// ============================================================================
// bdl_engine.sv : compute engine of one context
// ============================================================================

module bdl_engine
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT,
    parameter logic CtxId = 1'b0,
    localparam int unsigned PcW = 12
) (
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                              start_i,
    input  mode_e                             mode_i,
    input  curve_e                            curve_i,
    input  logic         [          3:0]      num_bases_i,
    input  logic         [MAX_BASES-1:0][2:0] slots_i,
    input  logic         [          2:0]      build_slot_i,
    input  fe_t          [MAX_BASES-1:0]      opl_i,
    input  fe_t          [MAX_BASES-1:0]      oph_i,
    input  fe_t                               pt_i,
    input  fe_t                               z_i,
    input  logic                              clear_i,
    input  logic                              abort_i,
    output logic                              busy_o,
    output logic                              done_o,
    output logic                              invalid_o,
    output logic                              fault_o,
    output fe_t                               result_o,
    output logic                              result_we_o,
    output logic                              build_ok_o,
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
  localparam int unsigned WindowIdxW = 6;
  localparam int unsigned CombIdxW = 5;
  localparam int unsigned TbIdxW = 5;
  localparam int unsigned ScratchOffW = 7;

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  uop_mul_t mul;
  uop_alu_t alu;
  bdl_sb_req_t sb;
  /* verilator lint_off UNUSEDSIGNAL */  // counter 2 and the high bits only count loops
  logic [NumCounters-1:0][CountW-1:0] loop_cnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic seq_fault;
  logic [PcW-1:0] entry;

  assign entry = bdl_ucode_pkg::entry(mode_i, curve_i);

  bdl_pseq u_pseq (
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
      .alu_o        (alu),
      .sb_o         (sb),
      .loop_cnt_o   (loop_cnt),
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
  logic issue_mem;
  logic mem_write;
  logic [NUM_FLAGS-1:0] flags;
  logic flag;

  assign column     = loop_cnt[0];
  assign base       = loop_cnt[1][ScalarIdxW-1:0];
  assign issue_scl  = issue_i && (alu.op == S_SCL);
  assign issue_res  = issue_i && (alu.op == S_RES);
  assign issue_verd = issue_i && (alu.op == S_VERD);
  assign issue_tb   = issue_i && (alu.op == S_TB);
  assign mem_write  = (alu.op == M_WR);
  assign issue_mem  = issue_i && ((alu.op == M_RD) || mem_write);
  assign flag       = flags[alu.flag];
  assign amode      = amode_e'(alu.imm[9:8]);

  // --------------------------------------------------------------------------
  // Register bank and ALU
  // --------------------------------------------------------------------------
  fe_t mul_a;
  fe_t mul_b;
  fe_t alu_a;
  logic [DigitW-1:0] digit0;
  logic dig_sign;
  logic [DigitW-1:0] dig_abs;
  logic tb_subtract;
  logic eb_we;
  logic eb_half;
  logic [CoordIdxW-1:0] eb_coord;
  fe_t eb_data;
  logic eb_cur;

  // The Gray-step flag of S_TB reaches its flag register on the digit-sign
  // input, which only S_DIG and S_TB sample.
  logic frf_sign;

  assign frf_sign = (alu.op == S_TB) ? tb_subtract : dig_sign;

  bdl_frf #(
      .Cfg(Cfg)
  ) u_frf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .curve_i   (curve_i),
      .issue_i   (issue_i),
      .mul_i     (mul),
      .alu_i     (alu),
      .base_i    (base),
      .opl_i     (opl_i),
      .oph_i     (oph_i),
      .pt_i      (pt_i),
      .z_i       (z_i),
      .mul_a_o   (mul_a),
      .mul_b_o   (mul_b),
      .mul_rsp_i (mul_rsp_i),
      .alu_a_o   (alu_a),
      .flags_o   (flags),
      .digit0_o  (digit0),
      .dig_sign_i(frf_sign),
      .dig_abs_i (dig_abs),
      .eb_we_i   (eb_we),
      .eb_half_i (eb_half),
      .eb_coord_i(eb_coord),
      .eb_data_i (eb_data),
      .eb_cur_o  (eb_cur)
  );

  always_comb begin
    mul_o         = '0;
    mul_o.valid   = sb.valid && mul.en;
    mul_o.mod_sel = mod_sel(mul.order, curve_i);
    mul_o.a       = mul_a;
    mul_o.b       = mul_b;
    mul_o.tag.ctx = CtxId;
    mul_o.tag.dst = mul.dst;
  end

  // --------------------------------------------------------------------------
  // Scalar unit
  // --------------------------------------------------------------------------
  logic [  CombIdxW-1:0] comb_idx;
  logic [ScalarIdxW-1:0] scalar_idx;

  assign scalar_idx = alu.imm[3] ? base : alu.imm[ScalarIdxW-1:0];

  bdl_scalar #(
      .Cfg(Cfg)
  ) u_scalar (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .curve_i      (curve_i),
      .we_i         (issue_scl),
      .wr_idx_i     (scalar_idx),
      .wr_data_i    (alu_a),
      .comb_base_i  (base),
      .comb_table_i (alu.imm[1:0]),
      .comb_column_i(column),
      .comb_idx_o   (comb_idx),
      .dig_idx_i    (column[WindowIdxW-1:0]),
      .dig_order_i  (alu.imm[0]),
      .dig_sign_o   (dig_sign),
      .dig_abs_o    (dig_abs)
  );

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
      .column_i    (column[TbIdxW-1:0]),
      .table_i     (loop_cnt[1][TbIdxW-1:0]),
      .kind_i      (alu.imm[7:2]),
      .coord_i     (alu.imm[1:0]),
      .write_i     (mem_write),
      .row_o       (tb_row),
      .quad_o      (tb_quad),
      .step_i      (issue_tb),
      .action_i    (alu.imm[1:0]),
      .flag_i      (flag),
      .subtract_o  (tb_subtract),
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
      .param_i   (alu.imm[ScratchOffW-1:0]),
      .slots_i   (slots_i),
      .base_i    (base),
      .comb_idx_i(comb_idx),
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
  logic [31:0] cycles_q;

  assign result_d = {flag, alu_a[FE_W-2:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q  <= '0;
      verdict_q <= 1'b0;
    end else if (clear_i) begin
      result_q  <= '0;
      verdict_q <= 1'b0;
    end else begin
      if (issue_res) begin
        result_q <= result_d;
      end
      if (start_i) begin
        verdict_q <= 1'b0;
      end else if (issue_verd && flag) begin
        verdict_q <= 1'b1;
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
  assign result_o    = issue_res ? result_d : result_q;
  assign result_we_o = issue_res;
  assign invalid_o   = verdict_q;
  assign fault_o     = seq_fault || tb_fault || mem_fault;
  assign cycles_o    = cycles_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  zeroized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> result_q == '0 && !verdict_q)
  else $error("result or verdict survives clear");

  tb_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_mem && amode == AM_TB |-> alu.imm[7:2] <= 6'd5)
  else $error("undefined table-builder address kind");

`endif

endmodule

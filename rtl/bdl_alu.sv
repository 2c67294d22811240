// ============================================================================
// bdl_alu.sv : modular ALU, flags and digits of one context
// ============================================================================

module bdl_alu
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT,
    localparam int unsigned DigitW = 4,
    localparam int unsigned BankIdxW = $clog2(BANK_DEPTH),
    localparam int unsigned FlagIdxW = $clog2(NUM_FLAGS),
    localparam int unsigned ImmW = IMM_W
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,
    input logic issue_i,
    input alu_op_e op_i,
    input logic order_i,
    input logic [BankIdxW-1:0] dst_i,
    input logic [FlagIdxW-1:0] flag_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the address mode of memory ops
    input logic [ImmW-1:0] imm_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input curve_e curve_i,
    input fe_t a_i,
    input fe_t b_i,
    input logic dig_sign_i,
    input logic [DigitW-1:0] dig_abs_i,
    output logic bank_we_o,
    output logic [BankIdxW-1:0] bank_dst_o,
    output fe_t bank_data_o,
    output logic [NUM_FLAGS-1:0] flags_o,
    output logic [DigitW-1:0] digit0_o
);

  // --------------------------------------------------------------------------
  // Types and widths
  // --------------------------------------------------------------------------
  localparam int unsigned DigitIdxW = $clog2(NUM_DIGITS);
  localparam int unsigned SumW = FE_W + 2;
  localparam int unsigned NumRoots = 16;
  localparam int unsigned BitIdxW = $clog2(FE_W);
  localparam int unsigned TsSelW = $clog2(bdl_tsqrt_pkg::TS_TABLES);

  // --------------------------------------------------------------------------
  // Moduli by bit column
  // --------------------------------------------------------------------------
  // A column holds bit i of every modulus, the field moduli in curve order and
  // then the group orders. The stage keeps one register for each distinct
  // column, loaded from the decoded modulus select, so that every modulus bit
  // of the add, subtract and compare paths comes straight from a flop.
  // Columns of all zeros or all ones are wired.
  localparam int unsigned NumCurves = $size(Cfg.curve);
  localparam int unsigned NumModuli = NUM_ORDERS * NumCurves;
  localparam int unsigned NumPatterns = 2 ** NumModuli;

  typedef logic [NumModuli-1:0] column_t;
  typedef logic [NumPatterns-1:0] column_set_t;

  function automatic column_t modulus_column(input logic [BitIdxW-1:0] index);
    column_t column;
    for (int unsigned c = 0; c < NumCurves; c++) begin
      column[c]           = Cfg.curve[c].p.modulus[index];
      column[NumCurves+c] = Cfg.curve[c].l.modulus[index];
    end
    return column;
  endfunction

  function automatic column_set_t columns_used();
    column_set_t used;
    used = '0;
    for (int unsigned position = 0; position < FE_W; position++) begin
      used[modulus_column(BitIdxW'(position))] = 1'b1;
    end
    used[0] = 1'b0;
    used[NumPatterns-1] = 1'b0;
    return used;
  endfunction

  localparam column_set_t ColumnsUsed = columns_used();

  // Register index of a column
  function automatic int unsigned columns_below(input int unsigned pattern);
    int unsigned count;
    count = 0;
    for (int unsigned v = 0; v < NumPatterns; v++) begin
      if (v < pattern && ColumnsUsed[v]) begin
        count++;
      end
    end
    return count;
  endfunction

  localparam int unsigned NumColumns = columns_below(NumPatterns);

  typedef column_t [NumColumns-1:0] column_list_t;

  function automatic column_list_t column_list();
    column_list_t list;
    list = '0;
    for (int unsigned v = 0; v < NumPatterns; v++) begin
      if (ColumnsUsed[v]) begin
        list[columns_below(v)] = column_t'(v);
      end
    end
    return list;
  endfunction

  localparam column_list_t Columns = column_list();

  function automatic column_t modulus_onehot(input logic order, input curve_e curve);
    column_t onehot;
    for (int unsigned c = 0; c < NumCurves; c++) begin
      onehot[c]           = (curve == curve_e'(c)) && !order;
      onehot[NumCurves+c] = (curve == curve_e'(c)) && order;
    end
    return onehot;
  endfunction

  typedef struct packed {
    alu_op_e               op;
    logic [NumColumns-1:0] modulus_bits;
    logic [TsSelW-1:0]     ts_sel;
    logic [BankIdxW-1:0]   dst;
    logic [FlagIdxW-1:0]   flag;
    logic [9:0]            imm;
    logic                  cond;
    logic [DigitW-1:0]     digit;
    fe_t                   a;
    fe_t                   b;
  } stage_t;

  function automatic logic executes(input alu_op_e op);
    logic result;
    unique case (op)
      A_ADD, A_SUB, A_CNEG, A_CSEL, A_MOV, A_CLR255, A_EQ, A_LTM, A_BIT, A_FLOP, A_FSET, A_ROOT16,
          A_LUT, S_DIG:
      result = 1'b1;
      default: result = 1'b0;
    endcase
    return result;
  endfunction

  function automatic logic takes_a(input alu_op_e op);
    logic result;
    unique case (op)
      A_ADD, A_SUB, A_CNEG, A_CSEL, A_MOV, A_CLR255, A_EQ, A_LTM, A_BIT, A_ROOT16: result = 1'b1;
      default: result = 1'b0;
    endcase
    return result;
  endfunction

  function automatic logic takes_b(input alu_op_e op);
    logic result;
    unique case (op)
      A_ADD, A_SUB, A_CSEL, A_EQ: result = 1'b1;
      default: result = 1'b0;
    endcase
    return result;
  endfunction

  // The four codes fill the field, so the case needs no default arm
  function automatic logic flag_fn(input logic first, input logic second, input flag_fn_e fn);
    logic result;
    result = 1'b0;
    unique case (fn)
      FN_AND:  result = first & second;
      FN_OR:   result = first | second;
      FN_ANDN: result = first & ~second;
      FN_XOR:  result = first ^ second;
    endcase
    return result;
  endfunction

  stage_t stage_d, stage_q;
  logic [NUM_FLAGS-1:0] flags_q;
  logic [NUM_DIGITS-1:0][DigitW-1:0] digits_q;

  // --------------------------------------------------------------------------
  // Issue stage
  // --------------------------------------------------------------------------
  column_t modulus_select;

  assign modulus_select = modulus_onehot(order_i, curve_i);

  always_comb begin
    stage_d = '0;
    if (issue_i && (executes(op_i) || (op_i == S_TB && imm_i[1:0] == 2'd0))) begin
      stage_d.op = op_i;
      for (int unsigned j = 0; j < NumColumns; j++) begin
        stage_d.modulus_bits[j] = |(modulus_select & Columns[j]);
      end
      stage_d.ts_sel = TsSelW'(curve_i == CURVE_PALLAS);
      stage_d.dst    = dst_i;
      stage_d.flag   = flag_i;
      stage_d.imm    = imm_i[9:0];
      stage_d.a      = takes_a(op_i) ? a_i : '0;
      stage_d.b      = takes_b(op_i) ? b_i : '0;
      unique case (op_i)
        A_CNEG, A_CSEL: stage_d.cond = flags_q[flag_i];
        A_FLOP:
        stage_d.cond = flag_fn(flags_q[imm_i[2:0]], flags_q[imm_i[5:3]], flag_fn_e'(imm_i[9:8]));
        A_FSET: stage_d.cond = imm_i[0];
        A_LUT: stage_d.digit = digits_q[imm_i[DigitIdxW-1:0]];
        S_TB: stage_d.cond = dig_sign_i;
        S_DIG: begin
          stage_d.cond  = dig_sign_i;
          stage_d.digit = dig_abs_i;
        end
        default: ;
      endcase
    end
  end

  // The stage holds zero whenever no op is in flight, so no operand stays
  // in it after its op has been written back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (clear_i) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage_d;
    end
  end

  // --------------------------------------------------------------------------
  // Execute stage
  // --------------------------------------------------------------------------
  fe_t modulus;

  for (genvar i = 0; i < FE_W; i++) begin : g_modulus
    localparam column_t Column = modulus_column(BitIdxW'(i));

    if (Column == '0) begin : g_zero
      assign modulus[i] = 1'b0;
    end else if (Column == '1) begin : g_one
      assign modulus[i] = 1'b1;
    end else begin : g_reg
      localparam int unsigned Index = columns_below(int'(Column));

      assign modulus[i] = stage_q.modulus_bits[Index];
    end
  end

  // Modular add, subtract and negate
  logic sub_mode;
  fe_t lhs_value;
  fe_t rhs_value;
  logic [SumW-1:0] lhs;
  logic [SumW-1:0] rhs;
  logic [SumW-1:0] correction;
  logic [SumW-1:0] raw_sum;
  logic [SumW-1:0] adjusted_sum;
  logic use_adjusted;
  fe_t mod_result;

  // A_CNEG is computed as 0 - a, so a zero operand stays zero.
  assign sub_mode = (stage_q.op == A_SUB) || (stage_q.op == A_CNEG);
  assign lhs_value = (stage_q.op == A_CNEG) ? '0 : stage_q.a;
  assign rhs_value = (stage_q.op == A_CNEG) ? stage_q.a : stage_q.b;

  assign lhs = {2'b00, lhs_value};
  assign rhs = sub_mode ? ~{2'b00, rhs_value} : {2'b00, rhs_value};
  assign correction = sub_mode ? {2'b00, modulus} : ~{2'b00, modulus};

  assign raw_sum = lhs + rhs + SumW'(sub_mode);
  assign adjusted_sum = lhs + rhs + correction + SumW'(1);

  assign use_adjusted = sub_mode ? raw_sum[SumW-1] : ~adjusted_sum[SumW-1];
  assign mod_result = use_adjusted ? adjusted_sum[FE_W-1:0] : raw_sum[FE_W-1:0];

  // Sixteenth roots of unity of the job curve
  fe_t  [NumRoots-1:0] roots;
  logic [NumRoots-1:0] root_match;
  logic [  DigitW-1:0] root_index;

  assign roots = bdl_tsqrt_pkg::ROOT16[stage_q.ts_sel];

  always_comb begin
    root_index = '0;
    for (int unsigned k = 0; k < NumRoots; k++) begin
      root_match[k] = (stage_q.a == roots[k]);
      root_index |= root_match[k] ? DigitW'(k) : '0;
    end
  end

  // Bank result
  fe_t lut_value;

  assign lut_value = bdl_tsqrt_pkg::TS_LUT[stage_q.ts_sel][stage_q.imm[7:4]][stage_q.digit];

  always_comb begin
    bank_we_o   = 1'b1;
    bank_dst_o  = stage_q.dst;
    bank_data_o = '0;
    unique case (stage_q.op)
      A_ADD, A_SUB: bank_data_o = mod_result;
      A_CNEG:       bank_data_o = stage_q.cond ? mod_result : stage_q.a;
      A_CSEL:       bank_data_o = stage_q.cond ? stage_q.a : stage_q.b;
      A_MOV:        bank_data_o = stage_q.a;
      A_CLR255:     bank_data_o = {1'b0, stage_q.a[FE_W-2:0]};
      A_LUT:        bank_data_o = lut_value;
      default:      bank_we_o = 1'b0;
    endcase
  end

  // Flag result
  logic flag_we;
  logic flag_value;

  always_comb begin
    flag_we    = 1'b1;
    flag_value = 1'b0;
    unique case (stage_q.op)
      A_EQ:                        flag_value = (stage_q.a == stage_q.b);
      A_LTM:                       flag_value = (stage_q.a < modulus);
      A_BIT:                       flag_value = stage_q.a[stage_q.imm[BitIdxW-1:0]];
      A_FLOP, A_FSET, S_DIG, S_TB: flag_value = stage_q.cond;
      A_ROOT16:                    flag_value = |root_match;
      default:                     flag_we = 1'b0;
    endcase
  end

  // Digit result
  logic digit_we;
  logic [DigitIdxW-1:0] digit_index;
  logic [DigitW-1:0] digit_value;

  always_comb begin
    digit_we    = 1'b1;
    digit_index = '0;
    digit_value = '0;
    unique case (stage_q.op)
      A_ROOT16: begin
        digit_index = stage_q.imm[DigitIdxW-1:0];
        digit_value = root_index;
      end
      S_DIG:   digit_value = stage_q.digit;
      default: digit_we = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Flag and digit registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q  <= '0;
      digits_q <= '0;
    end else if (clear_i) begin
      flags_q  <= '0;
      digits_q <= '0;
    end else begin
      if (flag_we) begin
        flags_q[stage_q.flag] <= flag_value;
      end
      if (digit_we) begin
        digits_q[digit_index] <= digit_value;
      end
    end
  end

  assign flags_o  = flags_q;
  assign digit0_o = digits_q[0];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_stage_idle_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stage_q.op == A_NOP) |-> (stage_q == '0))
  else $error("ALU stage holds data with no op in flight");

  a_root_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(root_match))
  else $error("operand matches more than one ROOT16 constant");

  a_stage_op_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stage_q.op == A_NOP) || (stage_q.op == S_TB) || executes(
      stage_q.op
  ))
  else $error("ALU stage holds an op it does not execute");

  a_curve_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i && executes(
      op_i
  ) |-> (int'(curve_i) < NumCurves))
  else $error("ALU op issued with an undefined curve");

  a_root_curve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i && (op_i inside {A_ROOT16, A_LUT}) |-> (curve_i != CURVE_ED25519))
  else $error("square-root table op issued on Ed25519");

  a_digit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i && (op_i == S_DIG) |-> (dig_abs_i <= DigitW'(8)))
  else $error("window digit magnitude above 8");
`endif

endmodule

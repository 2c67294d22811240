// ============================================================================
// bdl_frf.sv : register bank, entry buffer and operand network
// ============================================================================

module bdl_frf
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT,
    parameter int unsigned MulSrcCopies = 4,
    localparam int unsigned DigitW = 4,
    localparam int unsigned ScalarIdxW = $clog2(MAX_BASES),
    localparam int unsigned CoordIdxW = $clog2(EB_COORDS)
) (
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            clear_i,
    input  logic                            kill_i,
    input  curve_e                          curve_i,
    input  curve_e                          job_curve_i,
    input  logic                            issue_i,
    input  uop_mul_t                        mul_i,
    input  src_t         [MulSrcCopies-1:0] mul_a_copy_i,
    input  src_t         [MulSrcCopies-1:0] mul_b_copy_i,
    input  uop_alu_t                        alu_i,
    input  logic         [  ScalarIdxW-1:0] base_i,
    input  fe_t          [   MAX_BASES-1:0] opl_i,
    input  fe_t          [   MAX_BASES-1:0] oph_i,
    input  fe_t                             pt_i,
    input  fe_t                             z_i,
    output fe_t                             mul_a_o,
    output fe_t                             mul_b_o,
    input  bdl_mul_rsp_t                    mul_rsp_i,
    output fe_t                             alu_a_o,
    output logic         [   NUM_FLAGS-1:0] flags_o,
    output logic         [      DigitW-1:0] digit0_o,
    input  logic                            dig_sign_i,
    input  logic         [      DigitW-1:0] dig_abs_i,
    input  logic                            eb_we_i,
    input  logic                            eb_half_i,
    input  logic         [   CoordIdxW-1:0] eb_coord_i,
    input  fe_t                             eb_data_i,
    output logic                            eb_cur_o
);

  // --------------------------------------------------------------------------
  // Types and widths
  // --------------------------------------------------------------------------
  localparam int unsigned BankIdxW = $clog2(BANK_DEPTH);
  localparam int unsigned EbHalves = 2;
  localparam int unsigned NumSrc = 4;
  localparam int unsigned SliceW = FE_W / MulSrcCopies;

  typedef enum logic [1:0] {
    PORT_MUL_A = 2'd0,
    PORT_MUL_B = 2'd1,
    PORT_ALU_A = 2'd2,
    PORT_ALU_B = 2'd3
  } src_port_e;

  function automatic logic src_defined(input src_t src);
    logic defined;
    if (src[6:4] == SRC_BANK[6:4]) begin
      defined = 1'b1;
    end else if (src[6:2] == SRC_EB[6:2]) begin
      defined = 1'b1;
    end else if (src[6:5] == SRC_K[6:5]) begin
      defined = src[4:0] <= 5'(K_GY);
    end else if (src[6:4] == SRC_OPL[6:4]) begin
      defined = 1'b1;
    end else begin
      defined = src inside {SRC_PT, SRC_Z, SRC_OPLI, SRC_OPHI};
    end
    return defined;
  endfunction

  function automatic logic op_defined(input alu_op_e op);
    logic defined;
    unique case (op)
      A_NOP, A_ADD, A_SUB, A_CNEG, A_CSEL, A_MOV, A_CLR255, A_EQ, A_LTM, A_BIT, A_FLOP, A_FSET,
          A_ROOT16, A_LUT, M_RD, M_WR, M_SWAP, S_SCL, S_DIG, S_RES, S_VERD, S_TB,
          S_BLND:
      defined = 1'b1;
      default: defined = 1'b0;
    endcase
    return defined;
  endfunction

  fe_t [BANK_DEPTH-1:0] bank_q;
  fe_t [EbHalves-1:0][EB_COORDS-1:0] eb_q;
  logic eb_cur_q;

  // --------------------------------------------------------------------------
  // Multiplier write enables
  // --------------------------------------------------------------------------
  // A product returns exactly L_MUL cycles after its issue, so the bank keeps
  // the destinations of its products in flight and decodes the write enables
  // into registers a cycle ahead. The response arrives late in its cycle and
  // carries only the data onto the bank's write and forward paths. A kill
  // drops the products in flight, as the multipliers do.
  localparam int unsigned FlightStages = L_MUL - 1;

  typedef struct packed {
    logic                valid;
    logic [BankIdxW-1:0] dst;
  } flight_t;

  flight_t [FlightStages-1:0] flight_q;
  logic    [  BANK_DEPTH-1:0] mul_we_q;
  logic    [  BANK_DEPTH-1:0] mul_we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      mul_we_q <= '0;
    end else if (kill_i) begin
      flight_q <= '0;
      mul_we_q <= '0;
    end else begin
      flight_q[0].valid <= issue_i && mul_i.en;
      flight_q[0].dst   <= (issue_i && mul_i.en) ? mul_i.dst : '0;
      for (int unsigned s = 1; s < FlightStages; s++) begin
        flight_q[s] <= flight_q[s-1];
      end
      for (int unsigned i = 0; i < BANK_DEPTH; i++) begin
        mul_we_q[i] <= flight_q[FlightStages-1].valid
                     && (flight_q[FlightStages-1].dst == BankIdxW'(i));
      end
    end
  end

  assign mul_we = mul_we_q;

  // --------------------------------------------------------------------------
  // Constants of the job curve
  // --------------------------------------------------------------------------
  // Every bit that differs between curves is a register of its own, so that
  // the constant leg of the operand mux starts at a flop. Bits equal on every
  // curve are wired as constants. The job curve is set when the descriptor is
  // taken, long before the engine starts, so the registers load every cycle
  // and need no enable. They load through copies of the job curve, one per
  // 64 constant bits, because synthesis leaves the buffers of a net that
  // drives hundreds of D pins to the layout. The copies and the bits are
  // kept, because synthesis would otherwise join the registers that load the
  // same function of the curve back into one.
  localparam int unsigned ConstW = $bits(curve_const_t);
  localparam int unsigned ConstIdxW = $clog2(ConstW);
  localparam int unsigned NumCurves = $size(Cfg.curve);
  localparam int unsigned CopyBits = 64;
  localparam int unsigned NumCopies = (ConstW + CopyBits - 1) / CopyBits;

  typedef curve_const_t [NumCurves-1:0] const_table_t;

  function automatic const_table_t const_table();
    const_table_t consts;
    for (int unsigned c = 0; c < NumCurves; c++) begin
      consts[c] = curve_consts(Cfg, curve_e'(c));
    end
    return consts;
  endfunction

  localparam const_table_t ConstByCurve = const_table();

  function automatic logic const_bit_varies(input logic [ConstIdxW-1:0] index);
    logic varies;
    varies = 1'b0;
    for (int unsigned c = 1; c < NumCurves; c++) begin
      varies = varies | (ConstByCurve[c][index] != ConstByCurve[0][index]);
    end
    return varies;
  endfunction

  // A curve value above the last curve loads the last curve's bits, so that
  // the registers stay defined while a descriptor of an undefined curve is
  // refused
  function automatic logic const_bit(input curve_e curve, input logic [ConstIdxW-1:0] index);
    logic value;
    value = ConstByCurve[NumCurves-1][index];
    for (int unsigned c = 0; c + 1 < NumCurves; c++) begin
      if (curve == curve_e'(c)) begin
        value = ConstByCurve[c][index];
      end
    end
    return value;
  endfunction

  (* keep *) curve_e [NumCopies-1:0] curve_copy_q;
  curve_const_t const_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      curve_copy_q <= {NumCopies{curve_e'(0)}};
    end else begin
      curve_copy_q <= {NumCopies{job_curve_i}};
    end
  end

  for (genvar i = 0; i < ConstW; i++) begin : g_const
    if (const_bit_varies(ConstIdxW'(i))) begin : g_reg
      (* keep *) logic bit_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bit_q <= 1'b0;
        end else begin
          bit_q <= const_bit(curve_copy_q[i/CopyBits], ConstIdxW'(i));
        end
      end

      assign const_q[i] = bit_q;
    end else begin : g_fixed
      assign const_q[i] = ConstByCurve[0][i];
    end
  end

  function automatic fe_t const_value(input curve_const_t consts, input logic order,
                                      input logic [4:0] index);
    fe_t value;
    unique case (index)
      5'(K_ZERO):   value = '0;
      5'(K_ONE):    value = FE_W'(1);
      5'(K_MONE):   value = consts.mone[order];
      5'(K_R2):     value = consts.r2[order];
      5'(K_R3):     value = consts.r3[order];
      5'(K_D):      value = consts.d;
      5'(K_D2):     value = consts.d2;
      5'(K_SQRTM1): value = consts.sqrtm1;
      5'(K_GX):     value = consts.gx;
      5'(K_GY):     value = consts.gy;
      default:      value = '0;
    endcase
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Operand network
  // --------------------------------------------------------------------------
  // Each slice of a multiplier operand decodes its source from a copy of its
  // own, which the sequencer loads with the word. The ALU sources need no
  // copies, and every slice of them decodes the field itself.
  src_t [NumSrc-1:0][MulSrcCopies-1:0] src_code;
  logic [NumSrc-1:0] src_order;
  fe_t [NumSrc-1:0] src_value;

  assign src_code[PORT_MUL_A]  = mul_a_copy_i;
  assign src_code[PORT_MUL_B]  = mul_b_copy_i;
  assign src_code[PORT_ALU_A]  = {MulSrcCopies{alu_i.a}};
  assign src_code[PORT_ALU_B]  = {MulSrcCopies{alu_i.b}};
  assign src_order[PORT_MUL_A] = mul_i.order;
  assign src_order[PORT_MUL_B] = mul_i.order;
  assign src_order[PORT_ALU_A] = alu_i.order;
  assign src_order[PORT_ALU_B] = alu_i.order;

  // A product that arrives for the bank entry that a source names is
  // forwarded in the last select before the port. The response comes late in
  // the cycle and must reach the multiplier port in the same cycle.
  for (genvar s = 0; s < NumSrc; s++) begin : gen_src
    for (genvar c = 0; c < MulSrcCopies; c++) begin : gen_slice
      localparam int unsigned Lsb = c * SliceW;

      src_t code;
      logic forward;
      logic [SliceW-1:0] constant;
      logic [SliceW-1:0] stored;

      assign code     = src_code[s][c];
      assign constant = SliceW'(const_value(const_q, src_order[s], code[4:0]) >> Lsb);

      always_comb begin
        if (code[6:4] == SRC_BANK[6:4]) begin
          stored = bank_q[code[BankIdxW-1:0]][Lsb+:SliceW];
        end else if (code[6:2] == SRC_EB[6:2]) begin
          stored = eb_q[eb_cur_q][code[CoordIdxW-1:0]][Lsb+:SliceW];
        end else if (code[6:5] == SRC_K[6:5]) begin
          stored = constant;
        end else if (code[6:3] == SRC_OPL[6:3]) begin
          stored = opl_i[code[ScalarIdxW-1:0]][Lsb+:SliceW];
        end else if (code[6:3] == SRC_OPH[6:3]) begin
          stored = oph_i[code[ScalarIdxW-1:0]][Lsb+:SliceW];
        end else begin
          unique case (code)
            SRC_PT:   stored = pt_i[Lsb+:SliceW];
            SRC_Z:    stored = z_i[Lsb+:SliceW];
            SRC_OPLI: stored = opl_i[base_i][Lsb+:SliceW];
            SRC_OPHI: stored = oph_i[base_i][Lsb+:SliceW];
            default:  stored = '0;
          endcase
        end
      end

      assign forward = (code[6:4] == SRC_BANK[6:4]) && mul_we[code[BankIdxW-1:0]];

      assign src_value[s][Lsb+:SliceW] = forward ? mul_rsp_i.res[Lsb+:SliceW] : stored;
    end
  end

  assign mul_a_o = src_value[PORT_MUL_A];
  assign mul_b_o = src_value[PORT_MUL_B];
  assign alu_a_o = src_value[PORT_ALU_A];

  // --------------------------------------------------------------------------
  // ALU
  // --------------------------------------------------------------------------
  logic alu_we;
  logic [BankIdxW-1:0] alu_dst;
  fe_t alu_data;

  bdl_alu #(
      .Cfg(Cfg)
  ) u_alu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .issue_i    (issue_i),
      .op_i       (alu_i.op),
      .order_i    (alu_i.order),
      .dst_i      (alu_i.dst),
      .flag_i     (alu_i.flag),
      .imm_i      (alu_i.imm),
      .curve_i    (curve_i),
      .a_i        (src_value[PORT_ALU_A]),
      .b_i        (src_value[PORT_ALU_B]),
      .dig_sign_i (dig_sign_i),
      .dig_abs_i  (dig_abs_i),
      .bank_we_o  (alu_we),
      .bank_dst_o (alu_dst),
      .bank_data_o(alu_data),
      .flags_o    (flags_o),
      .digit0_o   (digit0_o)
  );

  // --------------------------------------------------------------------------
  // Bank write ports
  // --------------------------------------------------------------------------
  logic [BANK_DEPTH-1:0] alu_bank_we;

  always_comb begin
    for (int unsigned i = 0; i < BANK_DEPTH; i++) begin
      alu_bank_we[i] = alu_we && (alu_dst == BankIdxW'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else if (clear_i) begin
      bank_q <= '0;
    end else begin
      for (int unsigned i = 0; i < BANK_DEPTH; i++) begin
        if (mul_we[i]) begin
          bank_q[i] <= mul_rsp_i.res;
        end else if (alu_bank_we[i]) begin
          bank_q[i] <= alu_data;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry buffer
  // --------------------------------------------------------------------------
  // The swap lands at the end of the issue cycle, so the swapping word still
  // reads the half that was current when it issued.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eb_q     <= '0;
      eb_cur_q <= 1'b0;
    end else if (clear_i) begin
      eb_q     <= '0;
      eb_cur_q <= 1'b0;
    end else begin
      if (eb_we_i) begin
        eb_q[eb_half_i][eb_coord_i] <= eb_data_i;
      end
      if (issue_i && (alu_i.op == M_SWAP)) begin
        eb_cur_q <= ~eb_cur_q;
      end
    end
  end

  assign eb_cur_o = eb_cur_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_write_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(mul_we & alu_bank_we)))
  else $error("multiplier and ALU write the same bank entry in one cycle");

  a_flight_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mul_rsp_i.valid == (mul_we != '0))
    && (!mul_rsp_i.valid || mul_we[mul_rsp_i.tag.dst]))
  else $error("multiplier response out of step with the products in flight");

  a_mul_we_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mul_we))
  else $error("multiplier write enables not onehot");

  a_alu_we_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alu_bank_we))
  else $error("ALU write enables not onehot");

  // A lost copy would hand one slice of an operand the wrong source
  a_mul_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_a_copy_i == {MulSrcCopies{mul_i.a}} && mul_b_copy_i == {MulSrcCopies{mul_i.b}})
  else $error("copy of a multiply source differs from the multiply field");

  a_mul_src_defined :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i && mul_i.en |-> src_defined(
      mul_i.a
  ) && src_defined(
      mul_i.b
  ))
  else $error("multiply field uses an undefined source code");

  a_alu_src_a_defined :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i && alu_reads_a(
      alu_i.op
  ) |-> src_defined(
      alu_i.a
  ))
  else $error("ALU field source a is an undefined code");

  a_alu_src_b_defined :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i && alu_reads_b(
      alu_i.op
  ) |-> src_defined(
      alu_i.b
  ))
  else $error("ALU field source b is an undefined code");

  a_alu_op_defined :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> op_defined(alu_i.op))
  else $error("undefined ALU op issued");

  a_eb_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eb_we_i |-> !$isunknown(
      {eb_half_i, eb_coord_i}
  ))
  else $error("entry-buffer write address unknown");
`endif

endmodule

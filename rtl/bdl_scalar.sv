// ============================================================================
// bdl_scalar.sv : scalar registers, comb index and window digits
// ============================================================================

module bdl_scalar
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT,
    localparam int unsigned ScalarIdxW = $clog2(MAX_BASES),
    localparam int unsigned CombTeeth = 5,
    localparam int unsigned NumWindows = 64,
    localparam int unsigned WindowIdxW = $clog2(NumWindows),
    localparam int unsigned DigitW = 4
) (
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    clear_i,
    input  curve_e                  curve_i,
    input  logic                    we_i,
    input  logic   [ScalarIdxW-1:0] wr_idx_i,
    input  fe_t                     wr_data_i,
    input  logic   [ScalarIdxW-1:0] comb_base_i,
    input  logic   [           1:0] comb_table_i,
    input  logic   [           7:0] comb_column_i,
    output logic   [ CombTeeth-1:0] comb_idx_o,
    input  logic   [WindowIdxW-1:0] dig_idx_i,
    input  logic                    dig_order_i,
    output logic                    dig_sign_o,
    output logic   [    DigitW-1:0] dig_abs_o
);

  // --------------------------------------------------------------------------
  // Types and widths
  // --------------------------------------------------------------------------
  localparam int unsigned NibbleW = 4;
  localparam int unsigned GroupLen = 4;
  localparam int unsigned NumGroups = NumWindows / GroupLen;
  localparam int unsigned CombRowBits = 52;
  localparam int unsigned CombBlockBits = 13;
  localparam int unsigned CombPosW = 9;
  localparam logic [NibbleW:0] RadixHalf = 5'd8;
  localparam logic [NibbleW:0] Radix = 5'd16;

  typedef struct packed {
    logic              sign;
    logic [DigitW-1:0] mag;
  } digit_t;

  typedef digit_t [NumWindows-1:0] digits_t;

  // Signed digit of one nibble plus its incoming carry
  function automatic digit_t window_digit(input logic [NibbleW-1:0] nibble, input logic carry);
    logic   [NibbleW:0] sum;
    digit_t             digit;
    sum = {1'b0, nibble} + (NibbleW + 1)'(carry);
    if (sum >= RadixHalf) begin
      digit.sign = (sum != Radix);
      digit.mag  = DigitW'(Radix - sum);
    end else begin
      digit.sign = 1'b0;
      digit.mag  = DigitW'(sum);
    end
    return digit;
  endfunction

  // Recoding of a constant, evaluated at elaboration
  function automatic digits_t recode(input fe_t value);
    digits_t               digits;
    logic                  carry;
    logic    [NibbleW-1:0] nibble;
    carry = 1'b0;
    for (int unsigned i = 0; i < NumWindows; i++) begin
      nibble = value[i*NibbleW+:NibbleW];
      digits[i] = window_digit(nibble, carry);
      carry = (nibble >= NibbleW'(8)) || ((nibble == NibbleW'(7)) && carry);
    end
    return digits;
  endfunction

  localparam digits_t [1:0] OrderDigits = '{
      recode(Cfg.curve[CURVE_JUBJUB].l.modulus),
      recode(Cfg.curve[CURVE_ED25519].l.modulus)
  };

  // --------------------------------------------------------------------------
  // Scalar registers
  // --------------------------------------------------------------------------
  fe_t [MAX_BASES-1:0] scalar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scalar_q <= '0;
    end else if (clear_i) begin
      scalar_q <= '0;
    end else if (we_i) begin
      scalar_q[wr_idx_i] <= wr_data_i;
    end
  end

  // --------------------------------------------------------------------------
  // Comb index
  // --------------------------------------------------------------------------
  // Bit positions past the register read as zero, so any column count is safe.
  fe_t comb_scalar;

  assign comb_scalar = scalar_q[comb_base_i];

  always_comb begin
    logic [CombPosW-1:0] pos;
    for (int unsigned i = 0; i < CombTeeth; i++) begin
      pos = CombPosW'(CombRowBits * i) + CombPosW'(CombBlockBits) * CombPosW'(comb_table_i) +
          CombPosW'(comb_column_i);
      comb_idx_o[i] = pos[CombPosW-1] ? 1'b0 : comb_scalar[pos[CombPosW-2:0]];
    end
  end

  // --------------------------------------------------------------------------
  // Window recoding of register 0
  // --------------------------------------------------------------------------
  // Carry into nibble i+1 is set when nibble i is 8 or more (generate) or is 7
  // with a carry in (propagate). Stage 1 reduces each group of four nibbles,
  // stage 2 resolves the 16 group carries, stage 3 forms the digits.
  fe_t key;
  logic [NumWindows-1:0] gen;
  logic [NumWindows-1:0] prop;

  assign key = scalar_q[0];

  always_comb begin
    for (int unsigned i = 0; i < NumWindows; i++) begin
      gen[i]  = key[i*NibbleW+NibbleW-1];
      prop[i] = (key[i*NibbleW+:NibbleW] == NibbleW'(7));
    end
  end

  // Stage 1: group generate and propagate
  logic [NumGroups-1:0] group_gen_d;
  logic [NumGroups-1:0] group_prop_d;
  logic [NumGroups-1:0] group_gen_q;
  logic [NumGroups-1:0] group_prop_q;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_gen_d[g]  = 1'b0;
      group_prop_d[g] = 1'b1;
      for (int unsigned k = 0; k < GroupLen; k++) begin
        group_gen_d[g]  = gen[g*GroupLen+k] | (prop[g*GroupLen+k] & group_gen_d[g]);
        group_prop_d[g] = group_prop_d[g] & prop[g*GroupLen+k];
      end
    end
  end

  // Stage 2: carry into every group, Kogge-Stone over the groups
  logic [NumGroups-1:0] carry_out;
  logic [NumGroups-1:0] span_prop;
  logic [NumGroups-1:0] group_carry_d;
  logic [NumGroups-1:0] group_carry_q;

  always_comb begin
    carry_out = group_gen_q;
    span_prop = group_prop_q;
    for (int unsigned span = 1; span < NumGroups; span = span * 2) begin
      for (int unsigned g = NumGroups - 1; g >= span; g--) begin
        carry_out[g] = carry_out[g] | (span_prop[g] & carry_out[g-span]);
        span_prop[g] = span_prop[g] & span_prop[g-span];
      end
    end
    group_carry_d = {carry_out[NumGroups-2:0], 1'b0};
  end

  // Stage 3: digits
  digits_t digits_d;
  digits_t digits_q;

  always_comb begin
    logic carry;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      carry = group_carry_q[g];
      for (int unsigned k = 0; k < GroupLen; k++) begin
        digits_d[g*GroupLen+k] = window_digit(key[(g*GroupLen+k)*NibbleW+:NibbleW], carry);
        carry = gen[g*GroupLen+k] | (prop[g*GroupLen+k] & carry);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_gen_q   <= '0;
      group_prop_q  <= '0;
      group_carry_q <= '0;
      digits_q      <= '0;
    end else if (clear_i) begin
      group_gen_q   <= '0;
      group_prop_q  <= '0;
      group_carry_q <= '0;
      digits_q      <= '0;
    end else begin
      group_gen_q   <= group_gen_d;
      group_prop_q  <= group_prop_d;
      group_carry_q <= group_carry_d;
      digits_q      <= digits_d;
    end
  end

  // --------------------------------------------------------------------------
  // Digit read
  // --------------------------------------------------------------------------
  digit_t digit;

  assign digit      = dig_order_i ? OrderDigits[curve_i][dig_idx_i] : digits_q[dig_idx_i];
  assign dig_sign_o = digit.sign;
  assign dig_abs_o  = digit.mag;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  zeroized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> (scalar_q == '0) && (digits_q == '0) && (group_gen_q == '0) &&
      (group_prop_q == '0) && (group_carry_q == '0))
  else $error("scalar unit holds data after clear");

  digit_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dig_abs_o <= DigitW'(8)) && (dig_sign_o || dig_abs_o != DigitW'(8)))
  else $error("window digit outside [-8, 8)");
`endif

endmodule

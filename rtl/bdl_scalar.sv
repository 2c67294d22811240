// ============================================================================
// bdl_scalar.sv : scalar registers, blinding, comb positions and digits
// ============================================================================

module bdl_scalar
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT,
    localparam int unsigned ScalarIdxW = $clog2(MAX_BASES),
    localparam int unsigned TableIdxW = $clog2(COMB_TABLES),
    localparam int unsigned DigitW = 4
) (
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                         clk_i,
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         clear_i,
    input  curve_e                       curve_i,
    input  logic                         we_i,
    input  logic        [ScalarIdxW-1:0] wr_idx_i,
    input  fe_t                          wr_data_i,
    input  rho_t        [ MAX_BASES-1:0] rho_i,
    input  logic                         blind_i,
    input  logic        [ScalarIdxW-1:0] blind_idx_i,
    output logic                         blind_busy_o,
    input  logic                         mask_load_i,
    input  table_mask_t [ MAX_BASES-1:0] masks_i,
    input  logic                         mask_check_i,
    input  logic                         var_mask_load_i,
    input  logic        [VAR_MASK_W-1:0] var_mask_i,
    output logic        [ MAX_BASES-1:0] mask_bad_o,
    output logic                         var_mask_bad_o,
    input  logic        [ScalarIdxW-1:0] comb_base_i,
    input  logic        [ TableIdxW-1:0] comb_table_i,
    input  logic        [     COL_W-1:0] comb_column_i,
    output logic        [    MASK_W-1:0] comb_pos_o,
    output logic                         comb_neg_o,
    input  logic        [  WINDOW_W-1:0] dig_idx_i,
    input  logic                         dig_order_i,
    output logic                         dig_sign_o,
    output logic        [    DigitW-1:0] dig_abs_o
);

  // --------------------------------------------------------------------------
  // Widths and blinding schedule
  // --------------------------------------------------------------------------
  localparam int unsigned ScalarWords = (SCALAR_W + WORD_W - 1) / WORD_W;
  localparam int unsigned KeyWords = FE_W / WORD_W;
  localparam int unsigned WordIdxW = $clog2(ScalarWords);
  localparam int unsigned RhoDigitW = 5;
  localparam int unsigned RhoRadix = 2 ** RhoDigitW;
  localparam int unsigned RhoDigits = BLIND_MAX / RhoDigitW;
  localparam int unsigned MultipleW = FE_W + RhoDigitW;
  localparam int unsigned ColumnW = $clog2(MAX_COLS);
  localparam int unsigned ColumnCodes = 2 ** ColumnW;
  localparam int unsigned CurveCodes = 2 ** $bits(curve_e);
  localparam int unsigned NibbleW = 4;
  localparam int unsigned OddW = NibbleW - 1;
  localparam int unsigned NumNibbles = 2 ** WINDOW_W;
  localparam int unsigned WindowBits = NibbleW * MAX_WINDOWS;
  localparam int unsigned OrderWindows = 64;
  localparam int unsigned OrderWindowW = $clog2(OrderWindows);

  // Step 0 is idle. The pulse registers the index, and step 1 selects rho
  // and adds its top digit, so that the wide rho select stays off the
  // micro-op decode path. Then come the other rho digits, one per step, and
  // one word of the carry resolve per step.
  localparam int unsigned StepW = $clog2(BLIND_LAT);
  localparam int unsigned StepRho = 1;
  localparam int unsigned StepResolve = StepRho + RhoDigits;
  localparam int unsigned StepLast = StepResolve + ScalarWords - 1;

  // --------------------------------------------------------------------------
  // Curve constants
  // --------------------------------------------------------------------------
  typedef logic [MultipleW-1:0] multiple_t;
  typedef multiple_t [RhoRadix-1:0] multiples_t;

  typedef struct packed {
    logic              sign;
    logic [DigitW-1:0] mag;
  } digit_t;

  typedef digit_t [OrderWindows-1:0] digits_t;

  // Widest k' of all curves
  function automatic int unsigned widest_blinded(input bdl_cfg_t cfg);
    int unsigned bits;
    bits = 0;
    for (int unsigned c = 0; c < NUM_CURVES; c++) begin
      if (blinded_bits(cfg, curve_e'(c)) > bits) begin
        bits = blinded_bits(cfg, curve_e'(c));
      end
    end
    return bits;
  endfunction

  localparam int unsigned AccW = widest_blinded(Cfg);

  typedef logic [AccW-1:0] acc_t;

  function automatic rho_t rho_mask(input int unsigned width);
    rho_t mask;
    for (int unsigned i = 0; i < BLIND_MAX; i++) begin
      mask[i] = (i < width);
    end
    return mask;
  endfunction

  // d * l for every rho digit d
  function automatic multiples_t order_multiples(input fe_t order);
    multiples_t multiple;
    multiple[0] = '0;
    for (int unsigned d = 1; d < RhoRadix; d++) begin
      multiple[d] = multiple[d-1] + MultipleW'(order);
    end
    return multiple;
  endfunction

  // Signed radix-16 digit of one nibble of l plus its incoming carry
  function automatic digit_t window_digit(input logic [NibbleW-1:0] nibble, input logic carry);
    logic   [NibbleW:0] sum;
    digit_t             digit;
    sum = {1'b0, nibble} + (NibbleW + 1)'(carry);
    if (sum >= (NibbleW + 1)'(8)) begin
      digit.sign = (sum != (NibbleW + 1)'(16));
      digit.mag  = DigitW'((NibbleW + 1)'(16) - sum);
    end else begin
      digit.sign = 1'b0;
      digit.mag  = DigitW'(sum);
    end
    return digit;
  endfunction

  function automatic digits_t recode(input fe_t value);
    digits_t               digits;
    logic                  carry;
    logic    [NibbleW-1:0] nibble;
    carry = 1'b0;
    for (int unsigned i = 0; i < OrderWindows; i++) begin
      nibble = value[i*NibbleW+:NibbleW];
      digits[i] = window_digit(nibble, carry);
      carry = (nibble >= NibbleW'(8)) || ((nibble == NibbleW'(7)) && carry);
    end
    return digits;
  endfunction

  // Every table has an entry for each curve code, so that no select passes
  // its end. The code that names no curve reads the entries of a zero order
  // and a zero rho width.
  localparam rho_t [CurveCodes-1:0] RhoMask = '{
      rho_mask(0),
      rho_mask(int'(Cfg.curve[CURVE_PALLAS].blind_w)),
      rho_mask(int'(Cfg.curve[CURVE_JUBJUB].blind_w)),
      rho_mask(int'(Cfg.curve[CURVE_ED25519].blind_w))
  };

  localparam multiples_t [CurveCodes-1:0] OrderMultiples = '{
      order_multiples('0),
      order_multiples(Cfg.curve[CURVE_PALLAS].l.modulus),
      order_multiples(Cfg.curve[CURVE_JUBJUB].l.modulus),
      order_multiples(Cfg.curve[CURVE_ED25519].l.modulus)
  };

  // Pallas has no l chain and never reads its row, which holds the digits of
  // q like the other rows hold those of l.
  localparam digits_t [CurveCodes-1:0] OrderDigits = '{
      recode('0),
      recode(Cfg.curve[CURVE_PALLAS].l.modulus),
      recode(Cfg.curve[CURVE_JUBJUB].l.modulus),
      recode(Cfg.curve[CURVE_ED25519].l.modulus)
  };

  // Top window of each curve
  localparam logic [CurveCodes-1:0][WINDOW_W-1:0] TopWindow = '{
      '0,
      WINDOW_W'(var_windows(Cfg, CURVE_PALLAS) - 1),
      WINDOW_W'(var_windows(Cfg, CURVE_JUBJUB) - 1),
      WINDOW_W'(var_windows(Cfg, CURVE_ED25519) - 1)
  };

  // Elaboration checks
  if (StepLast != BLIND_LAT - 1) begin : g_bad_schedule
    $error("blinding schedule does not end at BLIND_LAT");
  end
  if (RhoDigits * RhoDigitW != BLIND_MAX) begin : g_bad_digits
    $error("rho digits do not cover BLIND_MAX");
  end

  for (genvar c = 0; c < NUM_CURVES; c++) begin : g_check
    localparam int unsigned Bits = blinded_bits(Cfg, curve_e'(c));

    if (int'(Cfg.curve[c].blind_w) > BLIND_MAX || Bits > SCALAR_W) begin : g_bad_blind
      $error("blinded scalar does not fit its register");
    end
    if (comb_cols(Cfg, curve_e'(c)) > MAX_COLS) begin : g_bad_comb
      $error("comb columns exceed MAX_COLS");
    end
    if (var_windows(Cfg, curve_e'(c)) > MAX_WINDOWS) begin : g_bad_windows
      $error("window count exceeds MAX_WINDOWS");
    end
  end

  // --------------------------------------------------------------------------
  // Blinding control
  // --------------------------------------------------------------------------
  logic [StepW-1:0] step_q;
  logic [ScalarIdxW-1:0] blind_idx_q;
  curve_e blind_curve_q;
  logic rho_step;
  logic digit_step;
  logic resolve_step;
  logic last_step;
  logic [WordIdxW-1:0] resolve_word;

  assign rho_step     = (step_q == StepW'(StepRho));
  assign digit_step   = (step_q >= StepW'(StepRho)) && (step_q < StepW'(StepResolve));
  assign resolve_step = (step_q >= StepW'(StepResolve));
  assign last_step    = (step_q == StepW'(StepLast));
  assign resolve_word = WordIdxW'(step_q - StepW'(StepResolve));
  assign blind_busy_o = (step_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= '0;
      blind_idx_q   <= '0;
      blind_curve_q <= CURVE_ED25519;
    end else if (clear_i) begin
      step_q        <= '0;
      blind_idx_q   <= '0;
      blind_curve_q <= CURVE_ED25519;
    end else if (blind_i) begin
      step_q        <= StepW'(StepRho);
      blind_idx_q   <= blind_idx_i;
      blind_curve_q <= curve_i;
    end else if (last_step) begin
      step_q <= '0;
    end else if (blind_busy_o) begin
      step_q <= step_q + StepW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Scalar registers
  // --------------------------------------------------------------------------
  scalar_t [MAX_BASES-1:0] scalar_q;
  word_t resolve_data;

  // The top word is narrower than WORD_W, so the resolve writes bit by bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scalar_q <= '0;
    end else if (clear_i) begin
      scalar_q <= '0;
    end else begin
      if (we_i) begin
        scalar_q[wr_idx_i] <= SCALAR_W'(wr_data_i);
      end
      if (resolve_step) begin
        for (int unsigned i = 0; i < SCALAR_W; i++) begin
          if (resolve_word == WordIdxW'(i / WORD_W)) begin
            scalar_q[blind_idx_q][i] <= resolve_data[i%WORD_W];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Blinding datapath
  // --------------------------------------------------------------------------
  // Horner over the rho digits, most significant first, into a carry-save
  // pair. Rho bits at and above the curve's width are zero, so every curve
  // runs all digits and takes the same steps.
  rho_t rho_q;
  acc_t sum_q;
  acc_t carry_q;
  logic [1:0] word_carry_q;

  // Bit 0 of rho is set to the complement of bit 0 of k rather than to one.
  // Since l is odd, this makes k' odd for every k, as the signed recodings need.
  rho_t rho_start;
  logic key_odd;

  assign key_odd = scalar_q[blind_idx_q][0];
  assign rho_start = {
    rho_i[blind_idx_q][BLIND_MAX-1:1] & RhoMask[blind_curve_q][BLIND_MAX-1:1], !key_odd
  };

  // Digit steps. The pair is zero at the rho step, which adds the top digit
  // of rho straight from the select.
  rho_t rho_bits;
  logic [RhoDigitW-1:0] rho_digit;
  acc_t addend;
  acc_t shifted_sum;
  acc_t shifted_carry;
  acc_t step_sum;
  acc_t step_majority;
  acc_t step_carry;

  assign rho_bits = rho_step ? rho_start : rho_q;
  assign rho_digit = rho_bits[BLIND_MAX-1-:RhoDigitW];
  assign addend = AccW'(OrderMultiples[blind_curve_q][rho_digit]);
  assign shifted_sum = sum_q << RhoDigitW;
  assign shifted_carry = carry_q << RhoDigitW;
  assign step_sum = shifted_sum ^ shifted_carry ^ addend;
  assign step_majority = (shifted_sum & shifted_carry) | (shifted_sum & addend) |
      (shifted_carry & addend);
  assign step_carry = step_majority << 1;

  // Resolve step: k enters here, one word per step. The words of k are
  // copied at the rho step and shifted out, so the select of the blinded
  // register is not on the path into the word adder.
  logic [KeyWords-1:0][WORD_W-1:0] key_q;
  word_t key_word;
  word_t part_sum;
  word_t part_carry;
  logic [WORD_W:0] word_total;

  assign key_word = key_q[0];
  assign part_sum = sum_q[WORD_W-1:0] ^ carry_q[WORD_W-1:0] ^ key_word;
  assign part_carry = (sum_q[WORD_W-1:0] & carry_q[WORD_W-1:0]) |
      (sum_q[WORD_W-1:0] & key_word) | (carry_q[WORD_W-1:0] & key_word);
  assign word_total = {1'b0, part_sum} + {1'b0, part_carry[WORD_W-2:0], word_carry_q[1]} +
      (WORD_W + 1)'(word_carry_q[0]);
  assign resolve_data = word_total[WORD_W-1:0];

  // The shifts leave every register zero after the last step.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rho_q        <= '0;
      key_q        <= '0;
      sum_q        <= '0;
      carry_q      <= '0;
      word_carry_q <= '0;
    end else if (clear_i) begin
      rho_q        <= '0;
      key_q        <= '0;
      sum_q        <= '0;
      carry_q      <= '0;
      word_carry_q <= '0;
    end else if (digit_step) begin
      if (rho_step) begin
        key_q <= scalar_q[blind_idx_q][FE_W-1:0];
      end
      rho_q   <= rho_bits << RhoDigitW;
      sum_q   <= step_sum;
      carry_q <= step_carry;
    end else if (resolve_step) begin
      key_q        <= key_q >> WORD_W;
      sum_q        <= sum_q >> WORD_W;
      carry_q      <= carry_q >> WORD_W;
      word_carry_q <= last_step ? 2'b00 : {part_carry[WORD_W-1], word_total[WORD_W]};
    end
  end

  // --------------------------------------------------------------------------
  // Mask copies
  // --------------------------------------------------------------------------
  table_mask_t [MAX_BASES-1:0] masks_q;
  logic [VAR_MASK_W-1:0] var_mask_q;
  logic var_parity_q;
  logic [MAX_BASES-1:0] mask_bad_q;
  logic var_mask_bad_q;
  logic [MAX_BASES-1:0] mask_error;
  logic var_mask_error;

  // The context loads the copies in every start that names slots, a start
  // that fails included, and turns the check on only while it holds the claim
  always_comb begin
    for (int unsigned b = 0; b < MAX_BASES; b++) begin
      mask_error[b] = 1'b0;
      for (int unsigned t = 0; t < COMB_TABLES; t++) begin
        mask_error[b] = mask_error[b] | ((^masks_q[b].mask[t]) != masks_q[b].parity[t]);
      end
      mask_error[b] = mask_error[b] & mask_check_i;
    end
  end

  assign var_mask_error = (^var_mask_q) != var_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      masks_q        <= '0;
      var_mask_q     <= '0;
      var_parity_q   <= 1'b0;
      mask_bad_q     <= '0;
      var_mask_bad_q <= 1'b0;
    end else if (clear_i) begin
      masks_q        <= '0;
      var_mask_q     <= '0;
      var_parity_q   <= 1'b0;
      mask_bad_q     <= '0;
      var_mask_bad_q <= 1'b0;
    end else begin
      if (mask_load_i) begin
        masks_q <= masks_i;
      end
      if (var_mask_load_i) begin
        var_mask_q   <= var_mask_i;
        var_parity_q <= ^var_mask_i;
      end
      mask_bad_q     <= mask_bad_q | mask_error;
      var_mask_bad_q <= var_mask_bad_q | var_mask_error;
    end
  end

  assign mask_bad_o     = mask_bad_q;
  assign var_mask_bad_o = var_mask_bad_q;

  // --------------------------------------------------------------------------
  // Comb positions
  // --------------------------------------------------------------------------
  // Tooth i of table t at column j reads b[4Ci + Ct + j] = s[4Ci + Ct + j + 1],
  // so each tooth selects a table block at a constant offset, then a column.
  /* verilator lint_off UNUSEDSIGNAL */  // bit 0 of an odd scalar is never read
  scalar_t comb_scalar;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ColumnW-1:0] column;
  logic [CurveCodes-1:0][COMB_TEETH-1:0] curve_teeth;
  logic [COMB_TEETH-1:0] teeth;
  logic comb_sign;
  logic [MASK_W-1:0] comb_entry;

  assign comb_scalar = scalar_q[comb_base_i];
  assign column      = ColumnW'(comb_column_i);

  for (genvar c = 0; c < NUM_CURVES; c++) begin : g_comb
    localparam int unsigned Cols = comb_cols(Cfg, curve_e'(c));
    localparam int unsigned CombBits = COMB_TEETH * COMB_TABLES * Cols;

    logic [CombBits-1:0] bits;

    assign bits = {1'b1, comb_scalar[CombBits-1:1]};

    for (genvar i = 0; i < COMB_TEETH; i++) begin : g_tooth
      logic [COMB_TABLES-1:0][Cols-1:0] blocks;
      logic [ColumnCodes-1:0] block;

      assign blocks = bits[i*COMB_TABLES*Cols+:COMB_TABLES*Cols];
      assign block = ColumnCodes'(blocks[comb_table_i]);
      assign curve_teeth[c][i] = block[column];
    end
  end

  for (genvar c = NUM_CURVES; c < CurveCodes; c++) begin : g_no_curve
    assign curve_teeth[c] = '0;
  end

  assign teeth      = curve_teeth[curve_i];
  assign comb_sign  = teeth[COMB_TEETH-1];
  assign comb_entry = comb_sign ? teeth[MASK_W-1:0] : ~teeth[MASK_W-1:0];
  assign comb_neg_o = ~comb_sign;
  assign comb_pos_o = comb_entry ^ masks_q[comb_base_i].mask[comb_table_i];

  // --------------------------------------------------------------------------
  // Window digits
  // --------------------------------------------------------------------------
  // Nibble j of b is s[4j+4:4j+1] on every curve except in the top window,
  // whose top bit is the constant one of b.
  logic [WindowBits:0] key;
  logic [NumNibbles-1:0][NibbleW-1:0] nibbles;
  logic [NibbleW-1:0] nibble;
  logic [OddW-1:0] odd_entry;
  digit_t key_digit;
  digit_t order_digit;

  assign key = {1'b0, scalar_q[0][WindowBits-1:0]};

  always_comb begin
    nibbles = '0;
    for (int unsigned j = 0; j < MAX_WINDOWS; j++) begin
      nibbles[j] = key[NibbleW*j+1+:NibbleW];
    end
  end

  always_comb begin
    nibble = nibbles[dig_idx_i];
    if (dig_idx_i == TopWindow[curve_i]) begin
      nibble[NibbleW-1] = 1'b1;
    end
  end

  assign odd_entry      = nibble[NibbleW-1] ? nibble[OddW-1:0] : ~nibble[OddW-1:0];
  assign key_digit.sign = ~nibble[NibbleW-1];
  assign key_digit.mag  = DigitW'(odd_entry ^ var_mask_q);
  assign order_digit    = OrderDigits[curve_i][dig_idx_i[OrderWindowW-1:0]];

  assign dig_sign_o     = dig_order_i ? order_digit.sign : key_digit.sign;
  assign dig_abs_o      = dig_order_i ? order_digit.mag : key_digit.mag;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_zeroized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> (scalar_q == '0) && (rho_q == '0) && (key_q == '0) && (sum_q == '0) &&
      (carry_q == '0) &&
      (word_carry_q == '0) && (step_q == '0) && (masks_q == '0) && (var_mask_q == '0) &&
      !var_parity_q && (mask_bad_q == '0) && !var_mask_bad_q)
  else $error("scalar unit holds data after clear");

  a_idle_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !blind_busy_o |-> (rho_q == '0) && (key_q == '0) && (sum_q == '0) && (carry_q == '0) &&
      (word_carry_q == '0))
  else $error("blinding state left after the last step");

  a_blind_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) blind_i |-> !blind_busy_o)
  else $error("blinding started while busy");

  a_rho_step_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rho_step |-> (sum_q == '0) && (carry_q == '0))
  else $error("carry-save pair not zero at the rho step");

  a_blind_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      blind_busy_o && we_i |-> wr_idx_i != blind_idx_q)
  else $error("scalar written while it is blinded");

  a_blind_operand :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rho_step |-> scalar_q[blind_idx_q] < SCALAR_W'(curve_cfg(Cfg, blind_curve_q).l.modulus))
  else $error("blinded scalar is not below l");

  a_blind_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_step && !clear_i |=> scalar_q[blind_idx_q][0])
  else $error("blinded scalar is even");

  // One property a base, with the default action: an action block inside a
  // generate loop would be a line that coverage counts and never reaches.
  for (genvar b = 0; b < MAX_BASES; b++) begin : g_mask_sticky
    a_mask_bad_sticky :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mask_bad_o[b] && !clear_i |=> mask_bad_o[b]);

    a_mask_bad_checked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !mask_bad_o[b] && !mask_check_i |=> !mask_bad_o[b]);
  end

  a_var_mask_bad_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      var_mask_bad_o && !clear_i |=> var_mask_bad_o)
  else $error("k-table mask fault dropped without clear");

  a_key_digit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dig_order_i |-> dig_abs_o < DigitW'(VAR_ENTRIES))
  else $error("window digit entry outside the k table");

  a_order_digit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dig_order_i |-> (dig_abs_o <= DigitW'(8)) && (dig_sign_o || dig_abs_o != DigitW'(8)))
  else $error("digit of l outside [-8, 8)");
`endif

endmodule
